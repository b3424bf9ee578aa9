"""Register map of the CSR window and the expected results of accesses to it."""

ID_VALUE = 0x41464131
LINKS = 8                       # reduced build

# Word offset: (name, reset value, writable bits)
CORE_REGISTERS = {
    0x001: ("CONTROL", 0x0, 0x3),
    0x002: ("ADAPTER", 2 << 8, 0x1FFFF),
    0x003: ("ACTIVE_LINKS", (1 << LINKS) - 1, 0xFFFFFF),
    0x004: ("PLANES", (8 << 8) | 1, 0xF07),
    0x008: ("REFRESH_CYCLES", 425, 0xFFFF),
    0x009: ("GAP_TIMEOUT", 1700, 0xFFFF),
    0x00A: ("OPEN_TIMEOUT", 27200, 0xFFFFF),
    0x00B: ("SKEW_HOLD", 1275, 0xFFFF),
    0x00C: ("LINK_UP_CYCLES", 4250, 0xFFFFF),
    0x00D: ("REACH_TIMEOUT", 4250, 0xFFFFF),
    0x00E: ("AGE_OUT", 42500, 0xFFFFFF),
    0x00F: ("QUIET_CYCLES", 1700, 0xFFFFF),
    0x010: ("PACK_HOLD", 2, 0xF),
    0x011: ("IDLE_FORFEIT", 8, 0xFF),
    0x016: ("IRQ_MASK0", 0, 0xFFFFFFFF),
    0x017: ("IRQ_MASK1", 0, 0xFF),
    0x018: ("INJECT", 0, 0xF),
}

ID = 0x000
CONTROL = 0x001
PLANES = 0x004
SESSION = 0x005
STATUS = 0x006
QUIET_CYCLES = 0x00F
IRQ_STATUS0 = 0x014
IRQ_STATUS1 = 0x015
IRQ_MASK0 = 0x016
IRQ_MASK1 = 0x017
INJECT = 0x018
UNUSED_OFFSETS = [0x007, 0x012, 0x013, 0x019, 0x0FF, 0x1000, 0x3FFF]

# cfg outputs that mirror a register field: port name -> (offset, shift, width)
CFG_FIELDS = {
    "cfg_enable": (0x001, 0, 1),
    "cfg_mesh_mode": (0x001, 1, 1),
    "cfg_adapter_id": (0x002, 0, 8),
    "cfg_system_size": (0x002, 8, 9),
    "cfg_active_links": (0x003, 0, 24),
    "cfg_plane_count": (0x004, 0, 3),
    "cfg_class_count": (0x004, 8, 4),
    "cfg_refresh_cycles": (0x008, 0, 16),
    "cfg_gap_timeout_cycles": (0x009, 0, 16),
    "cfg_open_timeout_cycles": (0x00A, 0, 20),
    "cfg_skew_hold_cycles": (0x00B, 0, 16),
    "cfg_link_up_cycles": (0x00C, 0, 20),
    "cfg_reach_timeout_cycles": (0x00D, 0, 20),
    "cfg_age_out_cycles": (0x00E, 0, 24),
    "cfg_pack_hold_cycles": (0x010, 0, 4),
    "inject_target": (0x018, 0, 3),
    "inject_double_bit": (0x018, 3, 1),
}


def address(window, word):
    return (window << 16) | (word << 2)


def strobe_mask(strb):
    mask = 0
    for lane in range(4):
        if strb >> lane & 1:
            mask |= 0xFF << (8 * lane)
    return mask


def merge(old, new, strb):
    mask = strobe_mask(strb)
    return (old & ~mask) | (new & mask)


def irq_bit(window, event):
    """Status register and bit of event line `event` of the unit in `window`."""
    if window <= 8:
        return IRQ_STATUS0, 4 * (window - 1) + event
    return IRQ_STATUS1, 4 * (window - 9) + event


class CsrModel:
    """Expected contents of the core-domain CSR registers."""

    def __init__(self):
        self.values = {}
        self.reset()

    def reset(self):
        self.values = {offset: reset for offset, (_, reset, _) in CORE_REGISTERS.items()}

    def write(self, offset, data, strb=0xF):
        if offset not in CORE_REGISTERS:
            return
        _, _, writable = CORE_REGISTERS[offset]
        self.values[offset] = merge(self.values[offset], data, strb) & writable

    def read(self, offset):
        return self.values.get(offset, 0)

    def field(self, port):
        offset, shift, width = CFG_FIELDS[port]
        return (self.values[offset] >> shift) & ((1 << width) - 1)
