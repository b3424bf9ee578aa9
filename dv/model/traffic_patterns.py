"""Admissible traffic patterns"""

import random

from adapter_model import Packet

# Line rate of a reduced build, 800 Gb/s scaled by 8 of 24 links, in bytes per 425 MHz cycle
LINE_BYTES_PER_CYCLE = 800e9 / 8 / 425e6 * 8 / 24

# Average payload of the size mix below, used to turn load into packet rate
SIZE_MIXES = {
    "small": (64, 512),
    "mixed": (64, 2048),
    "large": (200, 9216),
}


class TrafficGenerator:
    """Packets whose source and destination rates keep every row and column of the rate
    matrix at or below the offered load, the admissible-traffic condition (1) of the
    load-balanced multipath switching paper (Section IV)."""

    def __init__(self, seed, sources, dests, ports, classes=8, pattern="uniform", load=0.2,
                 sizes="mixed", hot_fraction=0.5, bytes_per_cycle=LINE_BYTES_PER_CYCLE):
        self.rng = random.Random(seed)
        self.sources = list(sources)
        self.dests = list(dests)
        self.ports = ports
        self.classes = classes
        self.pattern = pattern
        self.load = load
        self.sizes = SIZE_MIXES[sizes]
        self.hot_fraction = hot_fraction
        self.bytes_per_cycle = bytes_per_cycle
        self.ident = 0
        self.permutation = {}
        if pattern == "permutation":
            shuffled = self.dests[:]
            while True:
                self.rng.shuffle(shuffled)
                if len(self.dests) < 2 or all(s != d for s, d in zip(self.sources, shuffled)):
                    break
            self.permutation = dict(zip(self.sources, shuffled))
        self.hot = self.dests[0]
        self.next_time = {s: 0.0 for s in self.sources}

    def size(self):
        low, high = self.sizes
        return self.rng.randint(low, high)

    def dest_for(self, source):
        if self.pattern == "permutation":
            return self.permutation[source]
        if self.pattern == "hotspot":
            # Cap the hot share so the hot column stays at or below line rate
            share = min(self.hot_fraction, 1.0 / (len(self.sources) * self.load))
            if self.rng.random() < share:
                return self.hot
            others = [d for d in self.dests if d != self.hot] or self.dests
            return self.rng.choice(others)
        return self.rng.choice(self.dests)

    def packet(self, source, time):
        self.ident += 1
        length = self.size()
        data = bytes(self.rng.getrandbits(8) for _ in range(length))
        return Packet(data=data, dest=self.dest_for(source), port=self.rng.randrange(self.ports),
                      tclass=self.rng.randrange(self.classes), source=source, ident=self.ident,
                      time=time)

    def until(self, now):
        """Packets whose offer time has come, in time order, at the configured load."""
        due = []
        rate = self.load * self.bytes_per_cycle
        for source in self.sources:
            while self.next_time[source] <= now:
                packet = self.packet(source, int(self.next_time[source]))
                due.append(packet)
                self.next_time[source] += len(packet.data) / rate
        due.sort(key=lambda p: p.time)
        return due
