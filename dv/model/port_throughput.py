"""Egress port throughput model"""

import math
from dataclasses import dataclass

from cell_codec import UNIT_BYTES
from system_config import DEFAULT_TIMERS
from traffic_patterns import LINE_BYTES_PER_CYCLE

PHASE = 65536
CREDIT_BYTES = 2048
CREDIT_BANK = 2
STATUS_STEP_UNITS = 16
STATUS_GAP = 32


@dataclass
class Stream:
    """Packets of one length offered at a steady rate on one (source, class) toward the port."""

    source: int
    tclass: int
    length: int
    rate: float

    @property
    def packets_per_cycle(self):
        return self.rate / self.length


def shaper_rate(line_bytes):
    """SHAPER_RATE that earns a line rate of line_bytes a cycle, in 2,048-byte credits per
    65,536 cycles, rounded up so the port never earns less than its line."""
    return math.ceil(line_bytes * PHASE / CREDIT_BYTES - 1e-9)


def shaped_bytes(rate):
    return rate * CREDIT_BYTES / PHASE


def line_bytes(ports=1):
    """Line rate of one of `ports` equal ports that share the reduced build's links."""
    return LINE_BYTES_PER_CYCLE / ports


class PortModel:
    """What one egress port must deliver when it is shaped at its line rate.

    The port carries every stream's offered bytes while their sum is within the shaped rate.
    Above it, classes share the port by weight and the streams of one class share their class
    equally, each capped at what it offers."""

    def __init__(self, line, streams, weights=None, timers=None, min_delay=20, max_delay=60,
                 jitter=8):
        self.line = line
        self.rate = shaper_rate(line)
        self.streams = list(streams)
        self.weights = weights or [1] * 8
        self.timers = dict(DEFAULT_TIMERS)
        self.timers.update(timers or {})
        self.path_spread = max_delay + jitter - min_delay

    @property
    def port_bytes(self):
        return shaped_bytes(self.rate)

    @property
    def offered(self):
        return sum(stream.rate for stream in self.streams)

    def shares(self):
        """Bytes a cycle that each stream must receive, by water-filling over classes and then
        over the streams of each class."""
        by_class = {}
        for stream in self.streams:
            by_class.setdefault(stream.tclass, []).append(stream)
        class_share = fill({tclass: sum(s.rate for s in members)
                            for tclass, members in by_class.items()},
                           {tclass: max(1, self.weights[tclass]) for tclass in by_class},
                           self.port_bytes)
        result = {}
        for tclass, members in by_class.items():
            inner = fill({index: s.rate for index, s in enumerate(members)},
                         {index: 1 for index in range(len(members))}, class_share[tclass])
            for index, stream in enumerate(members):
                result[(stream.source, stream.tclass)] = inner[index]
        return result

    def expected_bytes(self, cycles):
        return sum(self.shares().values()) * cycles

    def credit_period(self):
        return PHASE / self.rate

    def edge_allowance(self):
        """Bytes by which the backlog at the sources can differ between two window edges while
        the port keeps its rate.

        A stream's request lags its arrivals by one status step, or by what arrives in one
        refresh period when it fills more slowly, plus one packet, because a status is sent only
        at a packet end. The credit loop then adds a time that varies by the status gap, by the
        spread of the fabric paths each way and by the credits the port can bank, during which
        every stream keeps arriving."""
        refresh = self.timers["refresh"]
        step = STATUS_STEP_UNITS * UNIT_BYTES
        lag = sum(min(step, stream.rate * refresh) + stream.length for stream in self.streams)
        loop = STATUS_GAP + 2 * self.path_spread + CREDIT_BANK * self.credit_period()
        return lag + self.offered * loop

    def window(self, tolerance, share=0.5):
        """Cycles over which the edge allowance is at most `share` of the tolerated shortfall."""
        return math.ceil(self.edge_allowance() / (share * tolerance * self.port_bytes))


def fill(demands, weights, capacity):
    """Max-min share of capacity by weight, each key capped at its demand."""
    result = {key: 0.0 for key in demands}
    open_keys = {key for key, demand in demands.items() if demand > 0}
    left = capacity
    while open_keys and left > 1e-12:
        total = sum(weights[key] for key in open_keys)
        step = min((demands[key] - result[key]) / weights[key] for key in open_keys)
        step = min(step, left / total)
        for key in open_keys:
            result[key] += step * weights[key]
        left -= step * total
        open_keys = {key for key in open_keys if demands[key] - result[key] > 1e-12}
    return result
