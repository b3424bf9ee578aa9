"""System tables shared by every adapter"""

from dataclasses import dataclass, field

SMALL = {
    "links": 8, "adapters": 16, "ports": 4, "classes": 8, "voqs": 128, "ibufs": 512,
    "ebufs": 2048, "contexts": 128, "flows": 128, "sysports": 512, "mc_groups": 64,
}

# Reduced build with two links, 64 VOQs and 64 flows
LAYOUT = dict(SMALL, links=2, voqs=64, flows=64)

# Size sets by name, as in afa_pkg
SIZES = {"small": SMALL, "layout": LAYOUT}

DEFAULT_TIMERS = {
    "refresh": 425, "gap_timeout": 1700, "open_timeout": 27200, "skew_hold": 1275,
    "link_up": 4250, "reach_timeout": 4250, "age_out": 42500, "quiet": 1700, "pack_hold": 2,
    "forfeit": 8,
}

VOQS_PER_GROUP = 8


@dataclass
class FlowEntry:
    source: int
    source_voq: int
    port: int
    tclass: int


@dataclass
class SystemConfig:
    """Maps every (destination, port) to a VOQ group and every remote group to local flows."""

    system_size: int = 4
    size: dict = field(default_factory=lambda: dict(SMALL))
    plane_count: int = 2
    timers: dict = field(default_factory=lambda: dict(DEFAULT_TIMERS))
    shaper_rate: int = 0
    idle_budget: int = 4608
    status_step: int = 16
    status_gap: int = 32
    mc_groups: dict = field(default_factory=dict)

    @property
    def ports_used(self):
        groups = self.size["voqs"] // VOQS_PER_GROUP
        return max(1, min(self.size["ports"], groups // self.system_size))

    @property
    def port_rate(self):
        """Shaper rate per port so that all ports together earn the reduced build's line rate."""
        if self.shaper_rate:
            return self.shaper_rate
        return 7526 * self.size["links"] // 24 // self.ports_used

    def group_of(self, dest, port):
        return dest * self.ports_used + port

    def voq_base(self, dest, port):
        return self.group_of(dest, port) * VOQS_PER_GROUP

    def flow_base(self, source, port):
        return (source * self.ports_used + port) * VOQS_PER_GROUP

    def sysport(self, adapter, port):
        return adapter << 5 | port

    def sysport_table(self):
        """sysport index -> VOQ base, every mapped (destination, port)."""
        return {self.sysport(dest, port): self.voq_base(dest, port)
                for dest in range(self.system_size) for port in range(self.ports_used)}

    def groups_of(self, source):
        table = {}
        for dest in range(self.system_size):
            for port in range(self.ports_used):
                table[self.group_of(dest, port)] = (dest, self.flow_base(source, port))
        return table

    def flow_table(self, adapter):
        """flow -> FlowEntry at one destination adapter."""
        table = {}
        for source in range(self.system_size):
            for port in range(self.ports_used):
                for tclass in range(self.size["classes"]):
                    flow = self.flow_base(source, port) + tclass
                    table[flow] = FlowEntry(source, self.voq_base(adapter, port) + tclass,
                                            port, tclass)
        return table

    def mc_port(self, adapter, group):
        members = self.mc_groups.get(group, {})
        return members.get(adapter)

    def plane_of(self, link):
        return link % self.plane_count

    def table_writes(self, adapter):
        """(table, index, word) of every table entry software writes at one adapter, in order."""
        writes = [("sysport", sysport, sysport_word(base))
                  for sysport, base in self.sysport_table().items()]
        writes += [("group", group, group_word(dest, first_flow))
                   for group, (dest, first_flow) in self.groups_of(adapter).items()]
        writes += [("flow", flow, flow_word(entry))
                   for flow, entry in self.flow_table(adapter).items()]
        for group in self.mc_groups:
            port = self.mc_port(adapter, group)
            if port is not None:
                writes.append(("mc_port", group, mc_port_word(port)))
        writes += [("shaper", port, self.port_rate) for port in range(self.ports_used)]
        return writes


# Register encodings of the tables above

def sysport_word(voq_base):
    return 1 << 11 | (voq_base & 0x7FF)


def group_word(dest, first_flow):
    return 1 | (dest & 0xFF) << 1 | (first_flow & 0x7FF) << 9


def flow_word(entry):
    return (1 | (entry.source & 0xFF) << 1 | (entry.source_voq & 0x7FF) << 9
            | (entry.port & 0x1F) << 20 | (entry.tclass & 7) << 25)


def mc_port_word(port):
    return 1 << 5 | (port & 0x1F)
