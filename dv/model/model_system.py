"""Adapters joined through the fabric model"""

from adapter_model import AdapterModel
from clos_fabric import ClosFabric
from delivery_scoreboard import Scoreboard


class ModelSystem:
    """Every adapter a Python model; used to check the models against each other."""

    def __init__(self, config, seed="system", **fabric_args):
        self.config = config
        self.fabric = ClosFabric(config, seed=seed, **fabric_args)
        self.adapters = {}
        for adapter in range(config.system_size):
            model = AdapterModel(adapter, config)
            self.fabric.attach(model)
            self.adapters[adapter] = model
        self.scoreboard = Scoreboard()
        self.now = 0

    def offer(self, packet):
        source = self.adapters[packet.source]
        reason = source.offer(packet, self.now)
        if reason is None:
            if packet.mcast:
                ports = {a: self.config.mc_port(a, packet.mc_group)
                         for a in self.config.mc_groups.get(packet.mc_group, {})}
                self.scoreboard.offer(packet, sorted(ports), ports)
            else:
                self.scoreboard.offer(packet, [packet.dest])
        return reason

    def collect(self):
        for adapter, model in self.adapters.items():
            for item in model.delivered:
                self.scoreboard.deliver(adapter, item.data, item.source, item.port, item.tclass,
                                        item.mcast, item.mc_group, item.error, item.time)
            model.delivered.clear()

    def run(self, cycles, traffic=None):
        end = self.now + cycles
        while self.now < end:
            if traffic is not None:
                for packet in traffic.until(self.now):
                    self.offer(packet)
            self.fabric.step(self.now)
            if self.now % 16 == 0:
                self.collect()
            self.now += 1
        self.collect()

    def drain(self, limit=20000):
        """Run without new traffic until every owed packet is out or the limit passes."""
        start = self.now
        while self.scoreboard.outstanding() and self.now - start < limit:
            self.run(256)
        return self.now - start
