"""Register map"""

WIN_CSR = 0
WIN_PKT_IN = 1
WIN_IBUF = 2
WIN_REQ = 3
WIN_ISCHED = 4
WIN_SPRAY = 5
WIN_LINK = 6
WIN_REACH = 7
WIN_REORDER = 8
WIN_EBUF = 9
WIN_ESCHED = 10

TABLE = 0x1000
TABLE2 = 0x2000


def address(window, word):
    """APB byte address of a word inside a window."""
    return window << 16 | word << 2


# Window 0, afa_csr
CSR_ID = address(WIN_CSR, 0x000)
CSR_CONTROL = address(WIN_CSR, 0x001)
CSR_ADAPTER = address(WIN_CSR, 0x002)
CSR_ACTIVE_LINKS = address(WIN_CSR, 0x003)
CSR_PLANES = address(WIN_CSR, 0x004)
CSR_SESSION = address(WIN_CSR, 0x005)
CSR_STATUS = address(WIN_CSR, 0x006)
CSR_REFRESH_CYCLES = address(WIN_CSR, 0x008)
CSR_GAP_TIMEOUT = address(WIN_CSR, 0x009)
CSR_OPEN_TIMEOUT = address(WIN_CSR, 0x00A)
CSR_SKEW_HOLD = address(WIN_CSR, 0x00B)
CSR_LINK_UP_CYCLES = address(WIN_CSR, 0x00C)
CSR_REACH_TIMEOUT = address(WIN_CSR, 0x00D)
CSR_AGE_OUT = address(WIN_CSR, 0x00E)
CSR_QUIET_CYCLES = address(WIN_CSR, 0x00F)
CSR_PACK_HOLD = address(WIN_CSR, 0x010)
CSR_IDLE_FORFEIT = address(WIN_CSR, 0x011)
CSR_IRQ_STATUS0 = address(WIN_CSR, 0x014)
CSR_IRQ_STATUS1 = address(WIN_CSR, 0x015)
CSR_IRQ_MASK0 = address(WIN_CSR, 0x016)
CSR_IRQ_MASK1 = address(WIN_CSR, 0x017)
CSR_INJECT = address(WIN_CSR, 0x018)

ID_VALUE = 0x41464131
CONTROL_ENABLE = 1 << 0
CONTROL_MESH = 1 << 1
STATUS_RUNNING = 1 << 0
STATUS_IN_RESET = 1 << 1

INJECT_NONE = 0
INJECT_IBUF_DATA = 1
INJECT_IBUF_PTR_A = 2
INJECT_IBUF_PTR_B = 3
INJECT_EBUF_DATA = 4
INJECT_EBUF_PTR_A = 5
INJECT_EBUF_PTR_B = 6


def inject_word(target, double_bit):
    return (target & 7) | (double_bit & 1) << 3 | 1 << 4


# Window 1, afa_pkt_in
PKT_IN_CLASS_MAP = address(WIN_PKT_IN, 0x000)
PKT_IN_RX_PACKETS = address(WIN_PKT_IN, 0x010)
PKT_IN_DROP_UNMAPPED = address(WIN_PKT_IN, 0x012)
PKT_IN_DROP_DEPTH = address(WIN_PKT_IN, 0x013)
PKT_IN_DROP_RESERVE = address(WIN_PKT_IN, 0x014)
PKT_IN_TRUNCATED = address(WIN_PKT_IN, 0x015)
PKT_IN_ABORTED = address(WIN_PKT_IN, 0x016)
PKT_IN_DROP_AGED = address(WIN_PKT_IN, 0x017)
PKT_IN_RX_BYTES = address(WIN_PKT_IN, 0x018)
PKT_IN_DROP_CLASS = address(WIN_PKT_IN, 0x01A)


def sysport_address(sysport):
    return address(WIN_PKT_IN, TABLE + sysport)


# Window 2, afa_ibuf
IBUF_FREE_BUFFERS = address(WIN_IBUF, 0x000)
IBUF_RESERVE = address(WIN_IBUF, 0x001)
IBUF_DEPTH_LIMIT = address(WIN_IBUF, 0x002)
IBUF_ECC_CORRECTED = address(WIN_IBUF, 0x010)
IBUF_ECC_UNCORRECTABLE = address(WIN_IBUF, 0x011)
IBUF_POINTER_REPAIRED = address(WIN_IBUF, 0x012)

# Window 3, afa_req
REQ_STATUS_SENT = address(WIN_REQ, 0x000)
REQ_PRIORITY_SENT = address(WIN_REQ, 0x001)
REQ_FORFEIT_REQUESTS = address(WIN_REQ, 0x002)
REQ_FORFEITS_DEFERRED = address(WIN_REQ, 0x003)
REQ_EARLY_SENT = address(WIN_REQ, 0x004)
REQ_STATUS_STEP = address(WIN_REQ, 0x005)
REQ_STATUS_GAP = address(WIN_REQ, 0x006)


def group_address(group):
    return address(WIN_REQ, TABLE + group)


# Window 4, afa_isched
ISCHED_CLASS_WEIGHT = address(WIN_ISCHED, 0x000)
ISCHED_MC_WEIGHT = address(WIN_ISCHED, 0x001)
ISCHED_CELLS_SENT = address(WIN_ISCHED, 0x010)
ISCHED_CREDITS_ACCEPTED = address(WIN_ISCHED, 0x011)
ISCHED_CREDITS_IGNORED = address(WIN_ISCHED, 0x012)
ISCHED_FLUSHES = address(WIN_ISCHED, 0x013)
ISCHED_ABANDONED_CELLS = address(WIN_ISCHED, 0x014)
ISCHED_FORFEITS = address(WIN_ISCHED, 0x015)
ISCHED_FORFEITS_CANCELLED = address(WIN_ISCHED, 0x016)
ISCHED_FORFEITED_UNITS = address(WIN_ISCHED, 0x017)


def credit_address(voq):
    return address(WIN_ISCHED, TABLE + voq)


def dequeued_address(voq):
    return address(WIN_ISCHED, TABLE2 + voq)


# Window 5, afa_spray
SPRAY_DATA_CELLS = address(WIN_SPRAY, 0x000)
SPRAY_CTRL_CELLS = address(WIN_SPRAY, 0x001)
SPRAY_DROPPED_LINK_DOWN = address(WIN_SPRAY, 0x002)

# Window 6, links
LINK_UP = address(WIN_LINK, 0x000)
LINK_STATUS_QUEUE_DROPS = address(WIN_LINK, 0x010)
LINK_CREDIT_QUEUE_DROPS = address(WIN_LINK, 0x011)
LINK_REACH_QUEUE_DROPS = address(WIN_LINK, 0x012)
LINK_STATUS_QUEUE_PEAK = address(WIN_LINK, 0x014)
LINK_CREDIT_QUEUE_PEAK = address(WIN_LINK, 0x015)
LINK_REACH_QUEUE_PEAK = address(WIN_LINK, 0x016)


def link_counter_address(link, index):
    """index 0 RX_CELLS, 1 TX_CELLS, 2 CRC_ERRORS, 3 DOWN_COUNT."""
    return address(WIN_LINK, TABLE + 4 * link + index)


# Window 7, afa_reach
REACH_PEER_RESETS = address(WIN_REACH, 0x000)


def reach_row_address(link, word):
    return address(WIN_REACH, TABLE + 8 * link + word)


# Window 8, afa_reorder
REORDER_RELEASED = address(WIN_REORDER, 0x000)
REORDER_DUPLICATES = address(WIN_REORDER, 0x001)
REORDER_GAP_TIMEOUTS = address(WIN_REORDER, 0x002)
REORDER_OPEN_TIMEOUTS = address(WIN_REORDER, 0x003)
REORDER_STASH_USED = address(WIN_REORDER, 0x004)
REORDER_HOLD_CYCLES = address(WIN_REORDER, 0x005)
REORDER_RESYNCS = address(WIN_REORDER, 0x006)
REORDER_MC_TABLE_DROPS = address(WIN_REORDER, 0x007)
REORDER_INTAKE_STALLS = address(WIN_REORDER, 0x008)

# Window 9, afa_ebuf
EBUF_FREE_BUFFERS = address(WIN_EBUF, 0x000)
EBUF_RESERVE = address(WIN_EBUF, 0x001)
EBUF_PORT_THRESHOLD = address(WIN_EBUF, 0x002)
EBUF_CLASS_WEIGHT = address(WIN_EBUF, 0x003)
EBUF_FULL_LEVEL = address(WIN_EBUF, 0x004)
EBUF_POLICE_START = address(WIN_EBUF, 0x005)
EBUF_POLICE_CEILING = address(WIN_EBUF, 0x006)
EBUF_TX_PACKETS = address(WIN_EBUF, 0x010)
EBUF_POISON_DROPS = address(WIN_EBUF, 0x012)
EBUF_ECC_DROPS = address(WIN_EBUF, 0x013)
EBUF_ADMIT_DROPS = address(WIN_EBUF, 0x014)
EBUF_ECC_CORRECTED = address(WIN_EBUF, 0x015)
EBUF_MC_UNMAPPED_DROPS = address(WIN_EBUF, 0x016)
EBUF_POLICE_DROPS = address(WIN_EBUF, 0x017)

# Reset POLICE_START in units, two maximum packets, and POLICE_CEILING, the buffers above RESERVE
POLICE_START_DEFAULT = 2 * 144


def police_ceiling_default(ebufs):
    return (ebufs - 40) * 4


def mc_port_address(group):
    return address(WIN_EBUF, TABLE + group)


# Window 10, afa_esched
ESCHED_IDLE_BUDGET = address(WIN_ESCHED, 0x000)
ESCHED_CLASS_WEIGHT = address(WIN_ESCHED, 0x001)
ESCHED_RESEND_WAIT = address(WIN_ESCHED, 0x002)
ESCHED_CREDITS_SENT = address(WIN_ESCHED, 0x010)
ESCHED_CREDIT_CELLS = address(WIN_ESCHED, 0x011)
ESCHED_RESENDS = address(WIN_ESCHED, 0x012)
ESCHED_ADOPTIONS = address(WIN_ESCHED, 0x013)
ESCHED_IDLE_TOTAL = address(WIN_ESCHED, 0x014)
ESCHED_IDLE_PEAK = address(WIN_ESCHED, 0x015)
ESCHED_BUDGET_CUTS = address(WIN_ESCHED, 0x016)
ESCHED_CREDIT_DROPS = address(WIN_ESCHED, 0x017)


def flow_address(flow):
    return address(WIN_ESCHED, TABLE + flow)


def shaper_address(port):
    return address(WIN_ESCHED, TABLE2 + port)


# Counters read at the end of a test, by name
COUNTERS = {
    "rx_packets": PKT_IN_RX_PACKETS,
    "drop_unmapped": PKT_IN_DROP_UNMAPPED,
    "drop_depth": PKT_IN_DROP_DEPTH,
    "drop_reserve": PKT_IN_DROP_RESERVE,
    "truncated": PKT_IN_TRUNCATED,
    "aborted": PKT_IN_ABORTED,
    "drop_aged": PKT_IN_DROP_AGED,
    "drop_class": PKT_IN_DROP_CLASS,
    "ibuf_free": IBUF_FREE_BUFFERS,
    "ibuf_ecc_uncorrectable": IBUF_ECC_UNCORRECTABLE,
    "pointer_repaired": IBUF_POINTER_REPAIRED,
    "status_sent": REQ_STATUS_SENT,
    "early_sent": REQ_EARLY_SENT,
    "cells_sent": ISCHED_CELLS_SENT,
    "credits_accepted": ISCHED_CREDITS_ACCEPTED,
    "credits_ignored": ISCHED_CREDITS_IGNORED,
    "flushes": ISCHED_FLUSHES,
    "abandoned_cells": ISCHED_ABANDONED_CELLS,
    "data_cells": SPRAY_DATA_CELLS,
    "ctrl_cells": SPRAY_CTRL_CELLS,
    "dropped_link_down": SPRAY_DROPPED_LINK_DOWN,
    "peer_resets": REACH_PEER_RESETS,
    "released": REORDER_RELEASED,
    "duplicates": REORDER_DUPLICATES,
    "gap_timeouts": REORDER_GAP_TIMEOUTS,
    "open_timeouts": REORDER_OPEN_TIMEOUTS,
    "resyncs": REORDER_RESYNCS,
    "mc_table_drops": REORDER_MC_TABLE_DROPS,
    "ebuf_free": EBUF_FREE_BUFFERS,
    "tx_packets": EBUF_TX_PACKETS,
    "poison_drops": EBUF_POISON_DROPS,
    "ecc_drops": EBUF_ECC_DROPS,
    "admit_drops": EBUF_ADMIT_DROPS,
    "police_drops": EBUF_POLICE_DROPS,
    "credits_sent": ESCHED_CREDITS_SENT,
    "credit_cells": ESCHED_CREDIT_CELLS,
    "resends": ESCHED_RESENDS,
    "adoptions": ESCHED_ADOPTIONS,
    "forfeit_requests": REQ_FORFEIT_REQUESTS,
    "forfeits": ISCHED_FORFEITS,
    "forfeits_cancelled": ISCHED_FORFEITS_CANCELLED,
    "forfeited_units": ISCHED_FORFEITED_UNITS,
    "idle_peak": ESCHED_IDLE_PEAK,
    "budget_cuts": ESCHED_BUDGET_CUTS,
    "credit_drops": ESCHED_CREDIT_DROPS,
    "status_queue_drops": LINK_STATUS_QUEUE_DROPS,
    "credit_queue_drops": LINK_CREDIT_QUEUE_DROPS,
    "reach_queue_drops": LINK_REACH_QUEUE_DROPS,
}

# Packet-level drops that the ingress and egress count
PACKET_DROPS = ("drop_unmapped", "drop_aged", "drop_class", "drop_depth", "drop_reserve",
                "truncated", "aborted", "poison_drops", "ecc_drops", "admit_drops",
                "police_drops")

# Events that each may cost packets: cells dropped on links or timed out in reorder
LOSS_EVENTS = ("dropped_link_down", "gap_timeouts", "open_timeouts", "abandoned_cells",
               "crc_errors")


# Address of an entry of each table that software writes
TABLE_ADDRESS = {
    "sysport": sysport_address,
    "group": group_address,
    "flow": flow_address,
    "mc_port": mc_port_address,
    "shaper": shaper_address,
}


# Reset values that follow the build size, for a size dictionary such as SystemConfig.size
BUFFER_RESERVE_DEFAULT = 40
# Ingress RESERVE keeps at least the 35 cells a maximum packet takes before its last and the 8
# buffers below which enq.ready falls, and resets to that minimum
IBUF_RESERVE_MIN = 43
IBUF_RESERVE_DEFAULT = IBUF_RESERVE_MIN
DEPTH_LIMIT_MAX = 1024
CELL_BYTES = 256
UNIT_BYTES = 64
MAX_PKT_UNITS = 9216 // UNIT_BYTES
SIZED_THRESHOLD_EBUFS = 4096


def depth_limit_default(size):
    """Reset DEPTH_LIMIT in cells: 1,024, or seven eighths of a smaller ingress buffer."""
    return min(DEPTH_LIMIT_MAX, size["ibufs"] - size["ibufs"] // 8)


def idle_budget_default(size):
    """Reset IDLE_BUDGET in units: half a unit a buffer, so that idle credit spent at 2/5 of a
    buffer a unit takes at most a fifth of the egress buffers."""
    return size["ebufs"] // 2


def full_level_default(size):
    """Reset FULL_LEVEL in buffers: the reserve and three quarters of the egress buffers."""
    return BUFFER_RESERVE_DEFAULT + size["ebufs"] * 3 // 4


def port_threshold_default(size):
    """Reset PORT_THRESHOLD in cells: 1,024 from SIZED_THRESHOLD_EBUFS buffers up, else 128."""
    return 1024 if size["ebufs"] >= SIZED_THRESHOLD_EBUFS else 128


def sized_defaults(size):
    """Address and reset value of every register whose reset value follows the build size."""
    return {
        IBUF_RESERVE: IBUF_RESERVE_DEFAULT,
        EBUF_RESERVE: BUFFER_RESERVE_DEFAULT,
        EBUF_FULL_LEVEL: full_level_default(size),
        EBUF_PORT_THRESHOLD: port_threshold_default(size),
        IBUF_DEPTH_LIMIT: depth_limit_default(size),
        ESCHED_IDLE_BUDGET: idle_budget_default(size),
    }
