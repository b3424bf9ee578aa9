"""Three-stage Clos fabric model"""

import collections
import heapq
import random

from cell_codec import (
    CELL_MCAST, CELL_REACH, CELL_UNICAST, IDLE_WORDS, WORD_MASK, check_cell, control_cell,
    decode_cell, header_ok, join_payload, payload_words, reach_payload, unpack_header,
)

XOFF_ALLOWANCE = 40
IDLE_WORD_SET = {IDLE_WORDS[0]: 0, IDLE_WORDS[1]: 1}


class Port:
    """One adapter link as seen from its fabric element."""

    def __init__(self, adapter, link, plane, element):
        self.adapter = adapter
        self.link = link
        self.plane = plane
        self.element = element
        self.up = True
        self.queue = []               # (ready, order, cell) toward the adapter
        self.control = collections.deque()
        self.words = collections.deque()
        self.busy_until = 0
        self.adapter_xoff = 0         # fc[0] last seen from the adapter
        self.sent_xoff = 0            # fc[0] last sent to the adapter
        self.sent_xoff_since = None
        self.forced_xoff = False
        self.backlog = 0              # cells from this port not yet sent on
        self.rx_header = None
        self.rx_words = []
        self.rx_remaining = 0
        self.rx_start = 0
        self.corrupt_next = False
        self.line = "ok"              # words toward the adapter while down: pcs, silent or idle
        self.restore_at = None
        self.shadow = None            # cell the adapter sends on a down link, for the path record
        self.adapter_down = None      # (since, until) while the adapter alone has the link down


class CellPath:
    """Links that one data cell used and where it was lost."""

    def __init__(self, cell, uplink, now):
        self.cell = cell
        self.uplink = uplink
        self.sent = now
        self.downlinks = []           # (adapter, link, cycle the first word left)
        self.lost = []                # (reason, adapter, link, cycle)
        self.cut = False              # payload holds only the words sent before the cut


class ClosFabric:
    """Ingress, middle and egress elements of several stacked planes."""

    def __init__(self, config, seed="fabric", rtl_adapters=(), element_ports=4, middles=2,
                 min_delay=20, max_delay=60, jitter=8, xoff_threshold=24, reach_period=None,
                 model_period=4, multicast_path="link"):
        self.config = config
        self.rng = random.Random(seed)
        self.links = config.size["links"]
        self.planes = config.plane_count
        self.rtl = list(rtl_adapters)
        self.element_ports = element_ports
        self.middles = middles
        self.min_delay = min_delay
        self.max_delay = max_delay
        self.jitter = jitter
        self.xoff_threshold = xoff_threshold
        self.reach_period = reach_period or config.timers["refresh"]
        self.model_period = model_period
        self.multicast_path = multicast_path
        self.mc_targets = {}
        self.models = {}
        self.ports = {}
        self.order = 0
        self.path_delay = {}
        self.path_last = collections.defaultdict(int)
        self.middle_rr = collections.Counter()
        self.port_rr = collections.Counter()
        self.next_reach = 0
        self.errors = []
        self.stats = collections.Counter()
        self.drop_hook = None
        self.corrupt_hook = None
        self.ingress_hook = None
        self.rtl_cell_listeners = []
        self.rtl_delivery_listeners = []
        self.failed_middles = set()
        self.rtl_start_listeners = []
        self.paths = None
        self.restoring = []
        for adapter in range(config.system_size):
            for link in range(self.links):
                plane = link % self.planes
                position = adapter * (self.links // self.planes) + link // self.planes
                self.ports[(adapter, link)] = Port(adapter, link, plane, position // element_ports)
        self.rtl_ports = {a: [self.ports[(a, l)] for l in range(self.links)] for a in self.rtl}
        self.rtl_last = {a: None for a in self.rtl}

    # Attach Python adapters
    def attach(self, model):
        self.models[model.adapter_id] = model
        model.send = lambda link, cell, now, a=model.adapter_id: self.inject(a, link, cell, now)

    def xoff(self, adapter, link):
        port = self.ports[(adapter, link)]
        return self.fabric_xoff(port) or not port.up

    def fabric_xoff(self, port):
        return int(port.forced_xoff or port.backlog >= self.xoff_threshold)

    # Knobs
    def fail_link(self, adapter, link, line="pcs", now=0):
        """Take a link out of service. Toward an RTL adapter the line then drops pcs_ok and
        rx_valid (pcs), drops rx_valid only (silent), or keeps sending idle words (idle)."""
        port = self.ports[(adapter, link)]
        port.up = False
        port.line = line
        port.restore_at = None
        if port in self.restoring:
            self.restoring.remove(port)
        self.stats["cells_lost_link_down"] += len(port.queue) + bool(port.words)
        for _, _, cell in port.queue:
            self.release_backlog(cell)
            self.note_lost(cell, "link down", port, now)
        if port.words:
            self.note_lost(port.words[0][2], "link down", port, now)
        port.queue = []
        port.control.clear()
        port.words.clear()
        if port.rx_header is not None and line != "idle":
            port.shadow = (port.rx_header, list(port.rx_words), port.rx_remaining, port.rx_start)
        port.rx_header = None
        port.rx_remaining = 0

    def restore_link(self, adapter, link, hold=0, now=0):
        """Return a link to service, after hold cycles of idle words when hold is set."""
        port = self.ports[(adapter, link)]
        port.shadow = None
        if hold:
            port.line = "idle"
            port.restore_at = now + hold
            self.restoring.append(port)
            return
        port.up = True
        port.line = "ok"
        port.restore_at = None
        if port in self.restoring:
            self.restoring.remove(port)

    def adapter_link_down(self, adapter, link, since, until):
        """The RTL adapter has taken a link down from since until until while the fabric keeps
        the line working, so the cell it is sending there may end early with idle words."""
        self.ports[(adapter, link)].adapter_down = (since, until)

    def record_paths(self):
        """Keep, for every data cell, the links it used and where it was lost."""
        self.paths = collections.defaultdict(list)

    def path_key(self, cell):
        return (cell.cell_type, cell.source, cell.dest, cell.tclass, cell.seq)

    def note_sent(self, cell, adapter, link, now):
        if self.paths is None or not cell.is_data:
            return None
        path = CellPath(cell, (adapter, link), now)
        self.paths[self.path_key(cell)].append(path)
        return path

    def note_lost(self, cell, reason, port, now):
        path = cell.meta.get("path")
        if path is not None:
            path.lost.append((reason, port.adapter, port.link, now))

    def note_downlink(self, cell, port, now):
        path = cell.meta.get("path")
        if path is not None:
            path.downlinks.append((port.adapter, port.link, now))

    def set_delay(self, min_delay, max_delay, jitter):
        self.min_delay, self.max_delay, self.jitter = min_delay, max_delay, jitter
        self.path_delay.clear()

    # Routing
    def destinations(self, cell):
        if cell.cell_type == CELL_MCAST:
            return sorted(self.config.mc_groups.get(cell.dest, {}))
        return [cell.dest]

    def inject(self, adapter, link, cell, now):
        """A whole cell from an adapter enters its ingress element."""
        source = self.ports[(adapter, link)]
        path = self.note_sent(cell, adapter, link, now)
        if not source.up and source.line != "idle":
            self.stats["cells_in_on_down_link"] += 1
            if path is not None:
                path.lost.append(("uplink down", adapter, link, now))
            return
        if cell.cell_type == CELL_REACH:
            return
        if self.ingress_hook:
            self.ingress_hook(adapter, link, cell, now)
        if self.drop_hook and self.drop_hook(adapter, link, cell):
            self.stats["cells_dropped"] += 1
            if path is not None:
                path.lost.append(("dropped", adapter, link, now))
            return
        if path is not None:
            cell.meta["path"] = path
        self.stats["cells_in"] += 1

        # A multicast cell holds one place in its source's backlog until its last copy leaves
        if cell.cell_type == CELL_MCAST:
            cell.meta["copies"] = [0]
        for dest in self.destinations(cell):
            self.route(source, dest, cell, now)

    def route(self, source, dest, cell, now):
        plane_ports = [self.ports[(dest, l)] for l in range(source.plane, self.links, self.planes)
                       if (dest, l) in self.ports]
        candidates = [port for port in plane_ports if port.up]
        middles = [m for m in range(self.middles) if (source.plane, m) not in self.failed_middles]
        if not candidates or not middles:
            self.stats["cells_unreachable"] += 1
            self.note_lost(cell, "unreachable", source, now)
            return
        if cell.cell_type == CELL_MCAST:
            flow = cell.source * 64 + cell.dest * 8 + cell.tclass
            middle = middles[flow % len(middles)]
            target = self.multicast_target(source, dest, flow, plane_ports, candidates)
        else:
            key = (source.plane, source.element)
            middle = middles[self.middle_rr[key] % len(middles)]
            self.middle_rr[key] += 1
            target = candidates[self.port_rr[(dest, source.plane)] % len(candidates)]
            self.port_rr[(dest, source.plane)] += 1
        path = (source.plane, source.element, middle, target.element)
        if path not in self.path_delay:
            self.path_delay[path] = self.rng.randint(self.min_delay, self.max_delay)
        ready = now + self.path_delay[path] + self.rng.randint(0, self.jitter)
        ready = max(ready, self.path_last[path])
        self.path_last[path] = ready
        copy = cell.copy()
        copy.meta["from"] = (source.adapter, source.link)
        copies = copy.meta.get("copies")
        if copies is None or not copies[0]:
            source.backlog += 1
        if copies is not None:
            copies[0] += 1
        self.order += 1
        heapq.heappush(target.queue, (ready, self.order, copy))

    def loop_back(self, source, cell, now, delay):
        """Return a cell to its own sender on the link it left on, after a fixed delay."""
        copy = cell.copy()
        copy.meta["from"] = (source.adapter, source.link)
        source.backlog += 1
        self.order += 1
        heapq.heappush(source.queue, (now + delay, self.order, copy))

    def multicast_target(self, source, dest, flow, plane_ports, candidates):
        """Member link of one multicast flow. Each copy leaves on the member's link at the
        position of the link the cell came in on, so the flows of one source never gather from
        several of its links onto one link of a member. With multicast_path "flow" the flow hash
        picks the position instead. A flow keeps its member link while that link is up, and
        only the flows of a failed link are spread over the working links left in the plane,
        so no other flow is moved or reordered."""
        key = (source.adapter, source.link, flow, dest)
        target = self.mc_targets.get(key)
        if target is None or not target.up:
            position = flow if self.multicast_path == "flow" else source.link // self.planes
            target = plane_ports[position % len(plane_ports)]
            if not target.up:
                target = candidates[flow % len(candidates)]
            self.mc_targets[key] = target
        return target

    def release_backlog(self, cell):
        origin = cell.meta.get("from")
        if origin is None:
            return
        copies = cell.meta.get("copies")
        if copies is not None:
            copies[0] -= 1
            if copies[0]:
                return
        port = self.ports[origin]
        port.backlog = max(0, port.backlog - 1)

    def reach_rows(self):
        """Row of every adapter link. A plane names destination d on as many of an adapter's
        working links in that plane as d has there, so no source sends the plane more of d's
        cells than d's own links in it carry. The links are taken in link order from a rank
        that rotates with d, to spread the destinations with fewer links."""
        working = collections.defaultdict(list)
        for (adapter, link), port in sorted(self.ports.items()):
            if port.up:
                working[(adapter, port.plane)].append(link)
        rows = collections.defaultdict(int)
        adapters = range(self.config.system_size)
        for plane in range(self.planes):
            if all((plane, m) in self.failed_middles for m in range(self.middles)):
                continue

            # Destinations with at least k working links in the plane, for each k
            count = {dest: len(working[(dest, plane)]) for dest in adapters}
            at_least = [0] * (self.links + 1)
            for dest, links in count.items():
                for k in range(links + 1):
                    at_least[k] |= 1 << dest
            widest = max(count.values(), default=0)
            short = [dest for dest in adapters if 0 < count[dest] < widest]

            # Name every destination with enough links everywhere, the others on a few links
            for adapter in adapters:
                own = working[(adapter, plane)]
                for link in own:
                    rows[(adapter, link)] = at_least[len(own)]
                for dest in short:
                    if count[dest] >= len(own):
                        continue
                    for rank in range(count[dest]):
                        rows[(adapter, own[(rank + dest) % len(own)])] |= 1 << dest
        return rows

    def send_reach(self, now):
        rows = self.reach_rows()
        for key, port in self.ports.items():
            if port.up:
                payload = reach_payload(rows[key], sender=port.element)
                port.control.append(control_cell(CELL_REACH, 0, port.adapter, payload))

    # Per-cycle work
    def step(self, now):
        for port in [p for p in self.restoring if now >= p.restore_at]:
            self.restoring.remove(port)
            port.up = True
            port.line = "ok"
            port.restore_at = None
        if now >= self.next_reach:
            self.next_reach = now + self.reach_period
            self.send_reach(now)
        for adapter, model in self.models.items():
            for link in range(self.links):
                self.deliver_model(self.ports[(adapter, link)], model, now)
            if now % self.model_period == 0:
                model.tick(now, self.xoff)

    def next_for(self, port, now, adapter_xoff):
        if port.control:
            return port.control.popleft()
        if port.queue and port.queue[0][0] <= now and not adapter_xoff:
            cell = heapq.heappop(port.queue)[2]
            self.release_backlog(cell)
            return cell
        return None

    def deliver_model(self, port, model, now):
        while port.busy_until <= now:
            cell = self.next_for(port, now, False)
            if cell is None:
                return
            port.busy_until = max(port.busy_until, now) + 1 + payload_words(cell.length)
            self.note_downlink(cell, port, now)
            if self.corrupt_hook and self.corrupt_hook(port.adapter, port.link, cell):
                self.stats["cells_corrupted"] += 1
                self.note_lost(cell, "corrupted", port, now)
                continue
            model.receive(cell, port.link, port.busy_until)

    def rtl_words(self, adapter, now):
        """Words toward one RTL adapter this cycle: (data vector, ctrl, valid, pcs_ok) or None if unchanged."""
        data = 0
        ctrl = 0
        valid = 0
        pcs = 0
        for port in self.rtl_ports[adapter]:
            link = port.link
            if not port.up and port.line != "idle":
                pcs |= (port.line == "silent") << link
                continue
            valid |= 1 << link
            pcs |= 1 << link
            if not port.words and port.up:
                cell = self.next_for(port, now, port.adapter_xoff)
                if cell is not None:
                    words = cell.words(fc=self.fabric_xoff(port))
                    if "raw" in cell.meta:
                        words[1:] = cell.meta["raw"][1]
                    self.note_downlink(cell, port, now)
                    if self.corrupt_hook and self.corrupt_hook(adapter, link, cell):
                        index = self.rng.randrange(1, len(words))
                        words[index] ^= 1 << self.rng.randrange(128)
                        self.stats["cells_corrupted"] += 1
                        self.note_lost(cell, "corrupted", port, now)
                    port.words.extend((word, i == 0, cell) for i, word in enumerate(words))
            if port.words:
                word, is_ctrl, cell = port.words.popleft()
                if not port.words:
                    for listener in self.rtl_delivery_listeners:
                        listener(adapter, link, cell, now)
            else:
                word, is_ctrl = IDLE_WORDS[self.fabric_xoff(port)], True
            if is_ctrl:
                self.note_sent_xoff(port, word >> 79 & 1, now)
            data |= word << (128 * link)
            ctrl |= is_ctrl << link
        result = (data, ctrl, valid, pcs)
        if result == self.rtl_last[adapter]:
            return None
        self.rtl_last[adapter] = result
        return result

    def rtl_idle(self, adapter, idle_mask, xoff_mask, now):
        """Fast path: every link of the adapter sent an idle word."""
        for port in self.rtl_ports[adapter]:
            if not port.up and port.line != "idle":
                if port.shadow is not None:
                    self.shadow_word(port, IDLE_WORDS[0], True, now)
            elif port.rx_remaining:
                self.idle_inside_cell(port, now)
            self.note_xoff(port, xoff_mask >> port.link & 1, now)

    def note_xoff(self, port, xoff, now):
        port.adapter_xoff = xoff

    def note_sent_xoff(self, port, xoff, now):
        if xoff and not port.sent_xoff:
            port.sent_xoff_since = now
        port.sent_xoff = xoff

    def idle_inside_cell(self, port, now):
        """An idle word cuts the cell in progress, which is a fault unless the adapter has
        taken the link down."""
        window = port.adapter_down
        if window is None or not window[0] <= now < window[1]:
            self.framing(port, "idle word inside a cell", now)
            return
        self.cut_cell(port, port.rx_header, port.rx_words, port.rx_start, now)
        port.rx_header = None
        port.rx_remaining = 0
        port.rx_words = []

    def cut_cell(self, port, header, words, start, now):
        """Record a data cell that the adapter's transmitter cut as lost on its link."""
        if header is None or not header_ok(header):
            return
        cell = unpack_header(header)
        if cell.cell_type not in (CELL_UNICAST, CELL_MCAST):
            return
        cell.payload = join_payload(words)[:cell.length]
        self.stats["cells_cut"] += 1
        path = self.note_sent(cell, port.adapter, port.link, start)
        if path is not None:
            path.cut = True
            path.lost.append(("cut", port.adapter, port.link, now))

    def framing(self, port, text, now):
        self.errors.append(f"cycle {now} adapter {port.adapter} link {port.link}: {text}")
        port.rx_header = None
        port.rx_remaining = 0
        port.rx_words = []

    def rtl_tx(self, adapter, data, ctrl, now):
        """Words from one RTL adapter this cycle."""
        for port in self.rtl_ports[adapter]:
            link = port.link
            word = (data >> (128 * link)) & WORD_MASK
            is_ctrl = ctrl >> link & 1
            if is_ctrl and word not in IDLE_WORD_SET:
                for listener in self.rtl_start_listeners:
                    listener(adapter, link, word, now)

            # Ignore a failed link, whose transmitter may cut the cell in progress
            if not port.up and port.line != "idle":
                port.rx_header = None
                port.rx_remaining = 0
                if self.paths is not None:
                    self.shadow_word(port, word, is_ctrl, now)
                continue
            if is_ctrl:
                if word in IDLE_WORD_SET:
                    if port.rx_remaining:
                        self.idle_inside_cell(port, now)
                    self.note_xoff(port, IDLE_WORD_SET[word], now)
                    continue
                if port.rx_remaining:
                    self.framing(port, "control word inside a cell", now)
                if not header_ok(word):
                    self.framing(port, f"bad header crc16 {word:032x}", now)
                    continue
                header = unpack_header(word)
                if header.cell_type == 0:
                    self.framing(port, f"malformed idle word {word:032x}", now)
                    continue
                # Allow one cell in progress plus the receive pipeline before XOFF must hold
                if port.sent_xoff and now - port.sent_xoff_since > XOFF_ALLOWANCE:
                    self.errors.append(f"cycle {now} adapter {adapter} link {link}: "
                                       f"cell started {now - port.sent_xoff_since} cycles into XOFF")
                port.rx_header = word
                port.rx_words = []
                port.rx_remaining = payload_words(header.length) if 0 < header.length <= 256 else 4
                port.rx_start = now
                self.note_xoff(port, header.fc & 1, now)
            else:
                if not port.rx_remaining:
                    self.framing(port, "payload word outside a cell", now)
                    continue
                port.rx_words.append(word)
                port.rx_remaining -= 1
                if port.rx_remaining == 0:
                    self.rtl_cell(port, now)

    def rtl_cell(self, port, now):
        header, words = port.rx_header, port.rx_words
        port.rx_header = None
        port.rx_words = []
        faults = check_cell(header, words)
        if faults:
            self.errors.append(f"cycle {now} adapter {port.adapter} link {port.link}: "
                               + ", ".join(faults))
            return
        cell = decode_cell(header, words)
        cell.meta["raw"] = (header, words)
        cell.meta["start"] = port.rx_start
        cell.meta["end"] = now
        self.stats["rtl_cells"] += 1
        for listener in self.rtl_cell_listeners:
            listener(port.adapter, port.link, cell)
        if port.up or port.line == "idle":
            self.inject(port.adapter, port.link, cell, now)

    def shadow_word(self, port, word, is_ctrl, now):
        """Assemble what an RTL adapter sends on a down link, to record the cells lost there."""
        if is_ctrl:
            if port.shadow is not None:
                self.cut_cell(port, port.shadow[0], port.shadow[1], port.shadow[3], now)
            port.shadow = None
            if word in IDLE_WORD_SET or not header_ok(word):
                return
            header = unpack_header(word)
            if header.cell_type in (CELL_UNICAST, CELL_MCAST) and 0 < header.length <= 256:
                port.shadow = (word, [], payload_words(header.length), now)
            return
        if port.shadow is None:
            return
        header, words, remaining, start = port.shadow
        words.append(word)
        if remaining > 1:
            port.shadow = (header, words, remaining - 1, start)
            return
        port.shadow = None
        if check_cell(header, words):
            return
        cell = decode_cell(header, words)
        self.stats["cells_in_on_down_link"] += 1
        path = self.note_sent(cell, port.adapter, port.link, start)
        if path is not None:
            path.lost.append(("uplink down", port.adapter, port.link, now))
