"""Delivery scoreboard"""

import collections


class Scoreboard:
    """Checks in-order, duplicate-free and intact delivery per (source, class) stream."""

    def __init__(self, log=print):
        self.log = log
        self.expected = collections.defaultdict(collections.deque)
        self.offered = 0
        self.offered_bytes = 0
        self.delivered = 0
        self.delivered_bytes = 0
        self.skipped = []
        self.errors = []
        self.must_drop = set()
        self.history = {}

    @staticmethod
    def key(dest, source, port, tclass, mcast=0, mc_group=0):
        return (dest, source, port, tclass, mcast, mc_group)

    def offer(self, packet, dest_adapters, ports=None, expect_drop=False):
        """Record a packet offered at its source for every adapter that should output it."""
        self.offered += 1
        self.offered_bytes += len(packet.data)
        for dest in dest_adapters:
            port = packet.port if ports is None else ports[dest]
            key = self.key(dest, packet.source, port, packet.tclass, packet.mcast,
                           packet.mc_group if packet.mcast else 0)
            self.expected[key].append(packet)
            if expect_drop:
                self.must_drop.add((key, packet.ident))

    def deliver(self, dest, data, source, port, tclass, mcast=0, mc_group=0, error=0, time=0):
        """Match one output packet against the packets its stream still owes."""
        if error:
            self.errors.append(f"cycle {time}: adapter {dest} sent a packet with tuser.error set, "
                               f"source {source} class {tclass}")
            return None
        key = self.key(dest, source, port, tclass, mcast, mc_group if mcast else 0)
        queue = self.expected.get(key)
        if not queue:
            self.errors.append(f"cycle {time}: unexpected packet at adapter {dest} from source "
                               f"{source} port {port} class {tclass}, {len(data)} bytes")
            return None
        for index, packet in enumerate(queue):
            if packet.data == data:
                for _ in range(index):
                    self.skipped.append((key, queue.popleft()))
                queue.popleft()
                self.history[(key, data)] = (packet.ident, time)
                if (key, packet.ident) in self.must_drop:
                    self.errors.append(f"cycle {time}: packet {packet.ident} should have been "
                                       f"dropped but was delivered")
                self.delivered += 1
                self.delivered_bytes += len(data)
                return packet
        self.errors.append(f"cycle {time}: packet at adapter {dest} from source {source} class "
                           f"{tclass}, {len(data)} bytes, {self.diagnose(key, data)}")
        return None

    def diagnose(self, key, data):
        """Say whether an unmatched packet is a duplicate, out of order or corrupt."""
        if (key, data) in self.history:
            ident, time = self.history[(key, data)]
            return f"duplicate of packet {ident} delivered at cycle {time}"
        for skipped_key, packet in self.skipped:
            if skipped_key == key and packet.data == data:
                return f"out of order, packet {packet.ident} offered at cycle {packet.time} was " \
                       f"skipped by a later one"
        for other_key, queue in self.expected.items():
            for packet in queue:
                if packet.data == data:
                    return f"equals packet {packet.ident} owed on stream {other_key} (misrouted)"
        for other_key, packet in self.skipped:
            if packet.data[:256] == data[:256]:
                return f"starts like packet {packet.ident} ({len(packet.data)} bytes) on stream " \
                       f"{other_key} but differs later (cells of two packets joined)"
        for queue in self.expected.values():
            for packet in queue:
                if packet.data[:256] == data[:256]:
                    return f"starts like packet {packet.ident} ({len(packet.data)} bytes) but " \
                           f"differs later (cells of two packets joined)"
        return "matches no packet offered on that stream (corrupt or misrouted)"

    def outstanding(self):
        """Packets still owed, leaving out those that must be dropped."""
        return sum(1 for key, queue in self.expected.items() for packet in queue
                   if (key, packet.ident) not in self.must_drop)

    def lost(self):
        """Packets never delivered, excluding those that were meant to be dropped."""
        skipped = [(k, p) for k, p in self.skipped if (k, p.ident) not in self.must_drop]
        pending = [(k, p) for k, q in self.expected.items() for p in q
                   if (k, p.ident) not in self.must_drop]
        return skipped + pending

    def summary(self):
        return (f"offered {self.offered} packets, delivered {self.delivered}, skipped "
                f"{len(self.skipped)}, still owed {self.outstanding()}, errors {len(self.errors)}")
