"""Reference model of packet ingress: admission, segmentation, packing and cell CRC."""

import zlib
from dataclasses import dataclass, field

CELL_BYTES = 256
MAX_PKT_CELLS = 36
PACK_MAX_BYTES = 192
PACK_LIMIT = 3
UNIT_BYTES = 64
PORTS_PER_ADAPTER = 32


def payload_words(length):
    return max(4, (length + 15) // 16)


def units(length):
    return (length + UNIT_BYTES - 1) // UNIT_BYTES


@dataclass
class Beat:
    data: bytes
    last: bool
    adapter: int = 0
    port: int = 0
    tclass: int = 0
    mcast: bool = False
    mc_group: int = 0
    abort: bool = False


@dataclass
class Cell:
    payload: bytes
    mcast: bool
    voq: int
    dest: int
    mc_group: int
    port: int
    tclass: int
    sop: bool
    eop: bool
    poison: bool
    offset2: int = 0
    offset3: int = 0
    pkt_units: int = 0
    cycle: int = 0                    # cycle of the beat that opened the cell

    @property
    def length(self):
        return len(self.payload)

    @property
    def crc32(self):
        sent = self.payload + bytes(payload_words(self.length) * 16 - self.length)
        return zlib.crc32(sent)

    @property
    def data(self):
        return int.from_bytes(self.payload, "little")

    def describe(self):
        return (f"len={self.length} voq={self.voq} dest={self.dest} port={self.port} "
                f"class={self.tclass} mcast={int(self.mcast)} group={self.mc_group} "
                f"sop={int(self.sop)} eop={int(self.eop)} poison={int(self.poison)} "
                f"off2={self.offset2} off3={self.offset3} units={self.pkt_units} "
                f"crc={self.crc32:08x}")


@dataclass
class Counters:
    rx_packets: int = 0
    rx_bytes: int = 0
    drop_unmapped: int = 0
    drop_depth: int = 0
    drop_reserve: int = 0
    truncated: int = 0
    aborted: int = 0
    drop_aged: int = 0
    drop_class: int = 0


@dataclass
class IngressConfig:
    sysports: int = 512
    sysport_table: dict = field(default_factory=dict)  # index -> (valid, voq base)
    class_map: list = field(default_factory=lambda: list(range(8)))
    class_count: int = 8


class IngressModel:
    """Turns accepted beats, each with its cycle number, into the expected cell sequence."""

    def __init__(self, config, over_limit, reserve_short, pack_hold, aged=lambda cycle: set(),
                 class_count=None):
        self.config = config
        self.aged = aged                  # cycle of the first beat -> aged-out adapters
        self.class_count = class_count or (lambda cycle: config.class_count)
        self.pack_hold = pack_hold        # cycle -> hold setting
        self.over_limit = over_limit      # (mcast, voq) -> bool
        self.reserve_short = reserve_short  # (cycle of the first beat, cells before) -> bool
        self.cells = []
        self.counters = Counters()
        self.pack = None                  # open packed cell
        self.pack_packets = 0
        self.pack_last_cycle = 0
        self.packet = None

    # Destination of a packet
    def route(self, beat):
        mapped_class = self.config.class_map[beat.tclass]
        if beat.mcast:
            return True, mapped_class, mapped_class
        index = beat.adapter * PORTS_PER_ADAPTER + beat.port
        if index >= self.config.sysports:
            return False, 0, mapped_class
        valid, base = self.config.sysport_table.get(index, (False, 0))
        if not valid:
            return False, 0, mapped_class
        return True, (base + mapped_class) % 2048, mapped_class

    def close_pack(self):
        if self.pack is not None:
            self.pack.pkt_units = units(self.pack.length)
            self.cells.append(self.pack)
            self.pack = None

    def expire_pack(self, cycle):
        # A pack closes after pack_hold cycles with no joining packet
        if self.pack is not None and cycle - self.pack_last_cycle > self.pack_hold(cycle):
            self.close_pack()

    def beat(self, cycle, beat):
        self.expire_pack(cycle)
        first = self.packet is None
        if first:
            self.start_packet(cycle, beat)
        packet = self.packet
        self.counters.rx_bytes += len(beat.data)
        joined = False

        if not packet["drop"] and not packet["cut"]:
            index = packet["cells"]
            cut = index == MAX_PKT_CELLS - 1 and not beat.last
            poison = cut or (beat.last and beat.abort)
            packet["units"] += units(len(beat.data))
            cell = Cell(payload=beat.data, mcast=packet["mcast"], voq=packet["voq"],
                        dest=0 if packet["mcast"] else packet["dest"],
                        mc_group=packet["mc_group"] if packet["mcast"] else 0,
                        port=packet["port"], tclass=packet["tclass"], sop=index == 0,
                        eop=beat.last or cut, poison=poison, cycle=cycle)
            if cell.eop:
                cell.pkt_units = packet["units"]
            packet["cells"] += 1
            if cut:
                packet["cut"] = True
                self.counters.truncated += 1
            elif beat.last and beat.abort:
                self.counters.aborted += 1

            candidate = (first and beat.last and not beat.mcast and not beat.abort
                         and len(beat.data) <= PACK_MAX_BYTES and self.pack_hold(cycle) > 0)
            if candidate and self.pack is not None and self.can_join(cell):
                self.join(cycle, cell)
                joined = True
            else:
                self.close_pack()
                if candidate:
                    self.pack = cell
                    self.pack_packets = 1
                    self.pack_last_cycle = cycle
                else:
                    self.cells.append(cell)
        if not joined and self.pack is not None and self.pack_last_cycle != cycle:
            self.close_pack()
        if beat.last:
            self.packet = None

    def can_join(self, cell):
        pack = self.pack
        return ((pack.voq, pack.dest, pack.port, pack.tclass) ==
                (cell.voq, cell.dest, cell.port, cell.tclass)
                and self.pack_packets < PACK_LIMIT
                and pack.length + cell.length <= CELL_BYTES)

    def join(self, cycle, cell):
        offset = self.pack.length
        if self.pack_packets == 1:
            self.pack.offset2 = offset
        else:
            self.pack.offset3 = offset
        self.pack.payload += cell.payload
        self.pack_packets += 1
        self.pack_last_cycle = cycle
        if self.pack_packets == PACK_LIMIT or self.pack.length == CELL_BYTES:
            self.close_pack()

    def start_packet(self, cycle, beat):
        self.counters.rx_packets += 1
        mapped, voq, mapped_class = self.route(beat)
        drop = True
        if beat.tclass >= self.class_count(cycle):
            self.counters.drop_class += 1
        elif not mapped:
            self.counters.drop_unmapped += 1
        elif not beat.mcast and beat.adapter in self.aged(cycle):
            self.counters.drop_aged += 1
        elif self.over_limit(beat.mcast, voq):
            self.counters.drop_depth += 1
        elif self.reserve_short(cycle, self.started()):
            self.counters.drop_reserve += 1
        else:
            drop = False
        self.packet = {"drop": drop, "cut": False, "cells": 0, "units": 0, "voq": voq,
                       "mcast": beat.mcast, "dest": beat.adapter, "port": beat.port,
                       "tclass": mapped_class, "mc_group": beat.mc_group}

    def started(self):
        """Every cell started so far, the open packed cell included."""
        return self.cells + ([self.pack] if self.pack is not None else [])

    def finish(self):
        self.close_pack()
        return self.cells
