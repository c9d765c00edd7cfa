# Own-frame posts and the mode of a frame under load, against the model

import heapq
import random
import struct
from collections import Counter, defaultdict

import pytest
from scapy.all import Raw

import frames
import kf_regmap as rm
import kftm_sim as sim
from conftest import Miss
from test_ddt import RESET_TICK, AgingBench
from test_targets import LATENCY_LIMIT, figure, goose_like, sent_frames

INTERLINK_A = 8
INTERLINK_B = 9
INTERLINKS = (INTERLINK_A, INTERLINK_B)
EDGE = tuple(range(rm.NUM_EDGE))
EDGE_MASK = (1 << rm.NUM_EDGE) - 1
TO_RING = 1 << INTERLINK_A | 1 << INTERLINK_B
OTHER = {INTERLINK_A: INTERLINK_B, INTERLINK_B: INTERLINK_A}
PATH_ID = {INTERLINK_A: 0xA, INTERLINK_B: 0xB}
MODE_NAME = {rm.MODE_OFF: "off", rm.MODE_PRP: "prp", rm.MODE_HSR: "hsr"}

# Untagged edge frames for the ring all carry the node's SA, so the keys posted are
# (NODE_SA, 0..N-1) whatever order the pipeline numbers them in. Edge frames that bring
# their own redundancy header use CARRIER_SA and numbers of their own.
NODE_SA = "02:4b:46:0f:00:01"
CARRIER_SA = "02:4b:46:0f:00:02"
RING_DA = "02:4b:46:0f:ff:01"
PEER_DA = "02:4b:46:0f:fe:01"

OWN_TAG = 0x0F1
EDGE_TAG = 0x0F2
PAIR_TAG = 0x0F3
FILL_TAG = 0x0F4
PLAIN_TAG = 0x0F5
PRELOAD_TAG = 0x0F6

# Line timing in the testbench's units: 25 per cycle, 16 per byte time
SUB = 25
BYTE = 16
OVERHEAD = 24
MIN_GAP = (rm.MIN_LEN + OVERHEAD) * BYTE


def mac_text(value):
    return ":".join(f"{value >> shift & 0xFF:02x}" for shift in range(40, -8, -8))


def pair_mark(data):
    return struct.pack(">HB", PAIR_TAG, 0x5A) in data


def own_frame(size, port, number, vlan=None, goose=False, sa=NODE_SA):
    ethertype = frames.ETYPE_GOOSE if goose else frames.ETYPE_TEST
    da = frames.GOOSE_DA if goose else RING_DA
    packet = frames.head(da, sa, vlan, ethertype) / Raw(frames.marker(OWN_TAG, port, number))
    return frames.fit(packet, size, OWN_TAG * 7919 + port * 1009 + number)


def carried_frame(size, port, number, seq, mode):
    """Edge frame that already carries an HSR tag or a PRP trailer with its own number."""
    inner = own_frame(size - 6, port, number, sa=CARRIER_SA)
    if mode == rm.MODE_PRP:
        return frames.with_prp(inner, seq, 0xA)
    return frames.with_hsr(inner, seq, 0)


def returned(data, seq, left):
    """An untagged edge frame as the ring brings it back after it left interlink left."""
    return frames.with_hsr(data, seq, PATH_ID[left])


def peer_copies(mode, sa, seq, size, number, tag=PAIR_TAG):
    header = frames.head(PEER_DA, sa, None, frames.ETYPE_TEST)
    inner = frames.fit(header / Raw(frames.marker(tag, 0xEE, number)), size - 6,
                       tag * 7919 + number)
    if mode == rm.MODE_PRP:
        return {port: frames.with_prp(inner, seq, PATH_ID[port]) for port in INTERLINKS}
    return {port: frames.with_hsr(inner, seq, PATH_ID[port]) for port in INTERLINKS}


def filler(size, port, number):
    return frames.plain(size, port, number, tag=FILL_TAG)


def mask_of(ports):
    return sum(1 << port for port in ports)


# Checks shared by the tests

def egress_problems(bench, window=None):
    """Every egress port sends the model's frames, the numbers of the node's frames as seen
    where they are consistent, and in order per (source port, class). Copies of a peer pair
    may reach the pipeline in either order, so those frames are left out of the order."""
    low, high = window if window else (-1, 1 << 62)
    problems = list(sim.check_aborts(bench.log))
    seen = defaultdict(list)
    for record in bench.log.rx:
        if not record.abort and low < record.first and record.last < high:
            seen[record.port].append(record.data)
    expected = bench.renumber(seen, bench.model.expected_records(), problems)
    for port in range(rm.NUM_PORTS):
        want = expected[port]
        got = seen.get(port, [])
        missing = Counter(record.data for record in want) - Counter(got)
        extra = Counter(got) - Counter(record.data for record in want)
        for data, count in list(missing.items())[:4]:
            problems.append(f"port {port}: {count}x missing {len(data)} B {data[:24].hex()}")
        for data, count in list(extra.items())[:4]:
            problems.append(f"port {port}: {count}x unexpected {len(data)} B {data[:24].hex()}")
        if len(missing) > 4 or len(extra) > 4:
            problems.append(f"port {port}: {sum(missing.values())} missing and "
                            f"{sum(extra.values())} unexpected in all")
        if missing or extra:
            continue
        group_of = {record.data: (record.src, record.cls) for record in want}
        want_order = defaultdict(list)
        got_order = defaultdict(list)
        for record in want:
            if not pair_mark(record.data):
                want_order[group_of[record.data]].append(record.data)
        for data in got:
            if not pair_mark(data):
                got_order[group_of[data]].append(data)
        for group, sequence in want_order.items():
            if sequence != got_order[group]:
                problems.append(f"port {port}: frames from port {group[0]} class {group[1]} "
                                f"out of order")
    return problems


def final_reads(bench):
    """Every counter against the model, except DROP_DUP of the interlinks, which is summed
    because copies close in time may enter the pipeline in either order."""
    marks = {}
    for port in range(rm.NUM_PORTS):
        for name in rm.PORT_COUNTERS:
            free = name == "DROP_DUP" and port in INTERLINKS
            bench.rd(rm.stat_reg(port, name), check=not free)
            if free:
                marks[port] = len(bench.apb) - 1
    model_dup = {}
    bench.action(lambda model: model_dup.update(
        {port: model.counters[port]["DROP_DUP"] for port in INTERLINKS}))
    for cls in range(rm.NUM_CLASSES):
        bench.rd(rm.DROP_CLASS + 4 * cls)
    bench.rd(rm.DUP_DISCARD)
    bench.rd(rm.OWN_REMOVED)
    bench.rd(rm.DDT_OVERFLOW, check=False)
    marks["overflow"] = len(bench.apb) - 1
    bench.rd(rm.DDT_STATUS, check=False)
    marks["stash"] = len(bench.apb) - 1
    bench.rd(rm.STATUS)
    bench.rd(rm.NODE_SEQ)
    bench.rd(rm.IRQ_STATUS)
    return marks, model_dup


def read_problems(bench, marks, model_dup):
    log = bench.log
    problems = []
    seen = sum(log.apb[marks[port]].data for port in INTERLINKS)
    if seen != sum(model_dup.values()):
        problems.append(f"DROP_DUP of the interlinks {seen} in all, model "
                        f"{sum(model_dup.values())}")
    overflow = log.apb[marks["overflow"]].data
    if overflow:
        problems.append(f"DDT_OVERFLOW {overflow}, no live entry may be evicted here")
    return problems


def outcome_count(bench, frames_sent, outcome):
    return sum(1 for frame in frames_sent
               if bench.outcome_of.get((frame.port, frame.index)) == outcome)


# Load plan at line rate

class Budget:
    """Share of each egress port's line given to one group of sources. A frame fits when
    the group's backlog on every port it goes to stays under the limit."""

    def __init__(self, edge_share, ring_share, limit_cycles):
        self.share = [edge_share] * rm.NUM_EDGE + [ring_share] * len(INTERLINKS)
        self.limit = limit_cycles * SUB
        self.busy = [0.0] * rm.NUM_PORTS

    def cost(self, port, size):
        return (size + 6 + OVERHEAD) * BYTE / self.share[port]

    def room(self, ports, now, size):
        return all(max(self.busy[port], now) - now + self.cost(port, size) <= self.limit
                   for port in ports)

    def take(self, ports, now, size):
        for port in ports:
            self.busy[port] = max(self.busy[port], now) + self.cost(port, size)


class Planned:
    def __init__(self, port, start, data, dest, kind, mode, lossless=False):
        self.port = port
        self.start = start
        self.data = data
        self.dest = dest
        self.kind = kind
        self.mode = mode
        self.lossless = lossless
        self.end = start + len(data) * BYTE
        self.seq = None
        self.frame = None
        self.extra = None


class LoadPlan:
    """Frames of all ten ports at line rate from one common start, edge ports first, then
    both interlinks with the ring traffic that the edge frames cause.

    Edge ports send frames for the ring (untagged, GOOSE, or carrying their own header)
    beside edge-to-edge frames. The interlinks bring back every frame the node sent in
    HSR mode, copy A on interlink B and copy B on interlink A, plus peer pairs at skews up
    to the forget time, some of them in the same or adjacent cycles, lone peer copies and
    plain frames. An edge port gives at most EDGE_SHARE of its line to the other edge
    ports and as much to the interlinks, and an interlink gives OWN_SHARE to the node's
    frames and FORWARD_SHARE to the ring, so no egress port is oversubscribed. Where
    nothing fits a port sends a frame with an empty mask, which keeps its ingress busy."""

    EDGE_SHARE = 0.44
    OWN_SHARE = 0.6
    FORWARD_SHARE = 0.3
    LIMIT = 700
    GUARD = 300
    RING_SIZES = (60, 60, 60, 61, 64, 64, 66, 68, 72, 90, 128, 129, 200, 300)
    EDGE_SIZES = (60, 64, 65, 96, 127, 128, 129, 200, 256, 384, 511, 700, 1000, 1200, 1518)
    PEER_SIZES = (66, 66, 68, 70, 80, 100, 129, 200, 400, 1000, 1514)

    def __init__(self, rng, duration, windows, live, late=None, tick=None, forget=None,
                 return_delay=1000):
        self.rng = rng
        self.tick = tick
        self.forget = forget
        self.duration = duration * SUB
        self.windows = [(start * SUB, mode) for start, mode in windows]
        self.writes = [start for start, _ in self.windows[1:]]
        self.live = live
        self.late = late
        self.return_delay = return_delay
        self.planned = {port: [] for port in range(rm.NUM_PORTS)}
        self.numbers = 0
        self.carried_seq = 0x6000
        self.pairs = []
        self.returns = []
        self.peer_seq = {}
        self.counter = defaultdict(int)

    # time and modes

    def mode_at(self, time):
        mode = self.windows[0][1]
        for start, value in self.windows:
            if start <= time:
                mode = value
        return mode

    def guarded(self, low, high):
        margin = self.GUARD * SUB
        return any(low - margin < write < high + margin for write in self.writes)

    def near_write(self, time, span):
        margin = self.GUARD * SUB
        return any(time - margin < write < time + span + margin for write in self.writes)

    # edge ports

    def edge_frame(self, port, now, budget):
        rng = self.rng
        mode = self.mode_at(now)
        number = len(self.planned[port])
        kinds = ["own", "own", "own", "goose_ring", "carried", "edge", "edge", "edge",
                 "goose_edge"]
        rng.shuffle(kinds)
        for kind in kinds:
            if kind in ("own", "goose_ring", "carried"):
                if kind == "carried" and mode == rm.MODE_OFF:
                    continue
                size = rng.choice(self.RING_SIZES)
                if self.guarded(now, now + (size + OVERHEAD) * BYTE):
                    continue
                ports = list(INTERLINKS)
                if rng.random() < 0.2:
                    ports.append(rng.choice([dest for dest in EDGE if dest != port]))
                vlan = (rng.randrange(8), rng.randint(1, 4094)) if rng.random() < 0.2 else None
                if kind == "carried":
                    data = carried_frame(max(size, 66), port, number, self.carried_seq, mode)
                else:
                    data = own_frame(size, port, number, vlan=vlan, goose=kind == "goose_ring")
                if not budget.room(ports, now, len(data)):
                    continue
                budget.take(ports, now, len(data))
                self.carried_seq += kind == "carried"
                return Planned(port, now, data, mask_of(ports), kind, mode,
                               lossless=kind == "goose_ring" or (vlan is not None
                                                                 and vlan[0] in (5, 6)))
            size = rng.choice(self.EDGE_SIZES)
            others = [dest for dest in EDGE if dest != port]
            ports = rng.sample(others, rng.choice((1, 1, 1, 2, 3)))
            vlan = (rng.randrange(8), rng.randint(1, 4094)) if rng.random() < 0.3 else None
            if kind == "goose_edge":
                data = goose_like(max(size, 64), port, number, EDGE_TAG)
            else:
                data = frames.plain(max(size, 64) if vlan else size, port, number,
                                    tag=EDGE_TAG, vlan=vlan)
            if not budget.room(ports, now, len(data)):
                continue
            budget.take(ports, now, len(data))
            return Planned(port, now, data, mask_of(ports), kind, mode,
                           lossless=kind == "goose_edge" or (vlan is not None
                                                             and vlan[0] in (5, 6)))
        size = rng.choice((60, 64, 128, 300))
        return Planned(port, now, filler(size, port, number), 0, "filler", mode)

    def plan_edges(self):
        budget = Budget(self.EDGE_SHARE, self.OWN_SHARE, self.LIMIT)
        heap = [(0, port) for port in EDGE]
        while heap:
            now, port = heapq.heappop(heap)
            if now >= self.duration:
                continue
            item = self.edge_frame(port, now, budget)
            self.planned[port].append(item)
            self.counter[item.kind] += 1
            heapq.heappush(heap, (now + (len(item.data) + OVERHEAD) * BYTE, port))

        # Numbers in the model's order: last beat, lossless first, then port
        numbered = [item for port in EDGE for item in self.planned[port]
                    if item.kind in ("own", "goose_ring") and item.mode != rm.MODE_OFF]
        numbered.sort(key=lambda item: (round(item.end / SUB), not item.lossless, item.port))
        for seq, item in enumerate(numbered):
            item.seq = seq
        self.numbers = len(numbered)

        # The ring brings back what the node sent in HSR mode
        for item in numbered + [item for port in EDGE for item in self.planned[port]
                                if item.kind == "carried"]:
            if item.mode != rm.MODE_HSR:
                continue
            for left in INTERLINKS:
                late = self.late is not None and self.rng.random() < 0.15
                low, high = self.late if late else (self.return_delay, self.live)
                due = item.end + self.rng.randint(low, high) * SUB
                if item.kind == "carried":
                    data = item.data
                else:
                    data = returned(item.data, item.seq, left)
                self.returns.append((due, OTHER[left], data, late, item))

    # interlinks

    def peer_key(self):
        sa = 0x024B46EF0000 | self.rng.randrange(64) << 8
        seq = self.peer_seq.get(sa, self.rng.getrandbits(16))
        self.peer_seq[sa] = (seq + 1) & 0xFFFF
        return mac_text(sa), seq

    def ring_dest(self, port, mode, budget, now, size):
        """Edge ports of a ring frame, plus the other interlink in HSR mode."""
        ports = self.rng.sample(EDGE, self.rng.choice((1, 1, 2, 3)))
        if mode == rm.MODE_HSR:
            ports.append(OTHER[port])
        if not budget.room(ports, now, size):
            return None
        budget.take(ports, now, size)
        return ports

    def new_pair(self, now, budget, longest):
        mode = self.mode_at(now)
        size = self.rng.choice([size for size in self.PEER_SIZES if size <= longest])
        sa, seq = self.peer_key()
        number = len(self.pairs)
        copies = peer_copies(mode, sa, seq, size, number)
        switching = len(self.windows) > 1
        edges = self.rng.sample(EDGE, self.rng.choice((1, 2, 3)))
        dest = {}
        charge = []
        for port in INTERLINKS:
            ring = [OTHER[port]] if mode == rm.MODE_HSR else []
            dest[port] = edges + ring
            charge.append(ring)
        # Only one copy reaches the edge ports, unless the mode changes between the copies
        wanted = [edges + charge[0], charge[1] + (edges if switching else [])]
        if not all(budget.room(ports, now, size) for ports in wanted):
            return None
        for ports in wanted:
            budget.take(ports, now, size)
        pair = {"copies": copies, "dest": {port: mask_of(ports) for port, ports in dest.items()},
                "number": number, "frames": {}}
        self.pairs.append(pair)
        return pair

    def undecided(self, start, end):
        """A copy ending that long after the first may find the entry live or expired."""
        if self.forget is None:
            return False
        margin = 2 * BAND_MARGIN * SUB
        low = self.forget * SUB - margin
        high = (self.forget + self.tick) * SUB + margin
        return low < end - start < high

    def return_dest(self, item, port, late, now, budget):
        """A return the table should remove goes on round the ring. One that will be kept
        goes to an edge port instead, because on the other interlink it would be the same
        bytes as the frame the node sent there."""
        kept = late or self.mode_at(now) != rm.MODE_HSR or self.near_write(
            now, len(item.data) * BYTE)
        if not kept:
            return 1 << OTHER[port]
        edge = self.rng.choice([dest for dest in EDGE if not item.dest >> dest & 1])
        budget.take([edge], now, len(item.data))
        return 1 << edge

    def plan_interlinks(self):
        rng = self.rng
        budget = Budget(self.EDGE_SHARE, self.FORWARD_SHARE, self.LIMIT)
        free = {port: 0 for port in INTERLINKS}
        pending = {port: [] for port in INTERLINKS}
        for due, port, data, late, item in self.returns:
            heapq.heappush(pending[port], (due, len(pending[port]), "return", (data, late, item)))
        sync_every = 1500 * SUB
        next_sync = sync_every

        def emit(port, data, dest, kind, extra=None):
            mode = self.mode_at(free[port])
            item = Planned(port, free[port], data, dest, kind, mode)
            item.extra = extra
            self.planned[port].append(item)
            self.counter[kind] += 1
            free[port] += (len(data) + OVERHEAD) * BYTE
            return item

        def send(port, entry, now):
            _, _, kind, payload = entry
            if kind == "return":
                data, late, item = payload
                emit(port, data, self.return_dest(item, port, late, now, budget),
                     "late_return" if late else "return", item)
            else:
                pair = payload
                if kind == "late_pair":
                    edges = [dest for dest in EDGE if pair["dest"][port] >> dest & 1]
                    budget.take(edges, now, len(pair["copies"][port]))
                pair["frames"][port] = emit(port, pair["copies"][port], pair["dest"][port],
                                            "pair", pair)

        def fill(port, gap):
            # Frames with an empty mask of exactly gap, so the next frame starts on time
            while gap > 0:
                size = gap // BYTE - OVERHEAD
                if size > 1518:
                    size = min(1000, size - rm.MIN_LEN - OVERHEAD)
                emit(port, filler(size, port, len(self.planned[port])), 0, "filler")
                gap -= (size + OVERHEAD) * BYTE

        while min(free.values()) < self.duration:
            # Copies in the same or adjacent cycles: both lines are padded to one start
            if min(free.values()) >= next_sync:
                next_sync += sync_every
                start = max(free.values()) + MIN_GAP + BYTE
                start += -start % BYTE
                first = rng.choice(INTERLINKS)
                skew = rng.choice((0, 0, 1, 2, 3))
                extra = round(skew * SUB / BYTE) * BYTE
                if self.near_write(start, 2000 * SUB):
                    continue
                pairs = []
                for _ in range(rng.randint(1, 3)):
                    pair = self.new_pair(start, budget, 200)
                    if pair:
                        pairs.append(pair)
                if not pairs:
                    continue
                fill(first, start - free[first])
                fill(OTHER[first], start + extra - free[OTHER[first]])
                for pair in pairs:
                    for port in (first, OTHER[first]):
                        pair["frames"][port] = emit(port, pair["copies"][port],
                                                    pair["dest"][port], "pair", pair)
                continue

            port = min(INTERLINKS, key=lambda which: free[which])
            now = free[port]
            mode = self.mode_at(now)
            if pending[port] and pending[port][0][0] <= now:
                entry = heapq.heappop(pending[port])
                if not self.postpone(pending[port], entry, now):
                    send(port, entry, now)
                continue
            # Nothing due: a frame that ends before the next return or copy is due
            due = pending[port][0][0] if pending[port] else self.duration + 2000 * SUB
            longest = (due - now) // BYTE - OVERHEAD
            draw = rng.random()
            if draw < 0.35 and longest >= self.PEER_SIZES[0]:
                skew = rng.randint(4, self.live)
                pair = self.new_pair(now, budget, longest)
                if pair:
                    pair["frames"][port] = emit(port, pair["copies"][port], pair["dest"][port],
                                                "pair", pair)
                    heapq.heappush(pending[OTHER[port]], (now + skew * SUB, -pair["number"],
                                                          "pair", pair))
                    continue
            elif draw < 0.45 and longest >= self.PEER_SIZES[0]:
                size = rng.choice([size for size in self.PEER_SIZES if size <= longest])
                sa, seq = self.peer_key()
                number = 0x8000 + 0x4000 * (port - INTERLINK_A) + len(self.planned[port])
                copies = peer_copies(mode, sa, seq, size, number, tag=PLAIN_TAG)
                ports = self.ring_dest(port, mode, budget, now, size)
                if ports:
                    emit(port, copies[port], mask_of(ports), "lone")
                    continue
            elif draw < 0.55 and longest >= self.EDGE_SIZES[0]:
                size = rng.choice([size for size in self.EDGE_SIZES if size <= longest])
                ports = self.ring_dest(port, rm.MODE_OFF, budget, now, size)
                if ports:
                    data = frames.plain(size, port, len(self.planned[port]), tag=PLAIN_TAG)
                    emit(port, data, mask_of(ports), "plain")
                    continue
            emit(port, filler(rng.choice((60, 64, 100)), port, len(self.planned[port])), 0,
                 "filler")

        # Returns and second copies still owed when the traffic ends
        for port in INTERLINKS:
            while pending[port]:
                entry = heapq.heappop(pending[port])
                due = entry[0]
                if due > free[port]:
                    fill(port, max(MIN_GAP, due - free[port] + (-(due - free[port]) % BYTE)))
                if not self.postpone(pending[port], entry, free[port]):
                    send(port, entry, free[port])

    def postpone(self, queue, entry, now):
        """A copy that would end in the undecided ticks is sent after them instead. A return
        sent then is kept, and so is the second copy of a pair at the edge ports."""
        due, order, kind, payload = entry
        if kind == "return":
            data, late, item = payload
            start = item.end
        else:
            data = payload["copies"][INTERLINKS[0]]
            start = min(item.end for item in payload["frames"].values())
        if not self.undecided(start, now + len(data) * BYTE):
            return False
        later = start + (self.forget + self.tick + 4 * BAND_MARGIN) * SUB
        if kind == "return":
            payload = (data, True, item)
        heapq.heappush(queue, (later, order, "late_pair" if kind != "return" else kind,
                               payload))
        return True

    def queue(self, bench):
        for port in range(rm.NUM_PORTS):
            for item in self.planned[port]:
                item.frame = bench.tx(port, item.data, item.dest)

    def frames_of(self, kinds):
        return [item for port in range(rm.NUM_PORTS) for item in self.planned[port]
                if item.kind in kinds]


def run_plan(bench, plan, windows):
    """Queue the plan, write RED_CTRL at each window start, let the traffic finish and read
    every counter. Returns the read marks."""
    plan.queue(bench)
    now = 0
    for start, mode in windows[1:]:
        bench.wait(start - now)
        now = start
        bench.cfg(rm.RED_CTRL, mode)
    bench.sync()
    bench.drain(1000)
    return final_reads(bench)


BAND_MARGIN = 64


def plan_problems(bench, plan, windows, forget_cycles):
    """Stimulus checks from the log: the lines ran as planned, no numbered frame came near a
    mode write, pairs stayed inside the forget time and late returns outside it."""
    log = bench.log
    problems = []
    first = {(record.port, record.index): record for record in log.txq}
    heads = [(port, plan.planned[port][0].frame.index) for port in range(rm.NUM_PORTS)]
    starts = [first[head].first for head in heads if head in first]
    if len(set(starts)) != 1 or len(starts) != rm.NUM_PORTS:
        problems.append(f"ports did not start together: {starts}")
        return problems
    origin = starts[0]
    drift = 0
    for port in range(rm.NUM_PORTS):
        for item in plan.planned[port]:
            record = first.get((item.frame.port, item.frame.index))
            if record is None:
                problems.append(f"port {port} frame {item.frame.index} never taken")
                return problems
            drift = max(drift, abs(record.first - origin - item.start / SUB))
    if drift > 3:
        problems.append(f"lines drifted {drift:.1f} cycles from the plan")

    writes = [record.cycle for record in log.writes() if record.addr == rm.RED_CTRL][1:]
    numbered = plan.frames_of(("own", "goose_ring"))
    for write in writes:
        close = [item for item in numbered
                 if first[(item.port, item.frame.index)].first - 100 < write
                 < first[(item.port, item.frame.index)].last + 100]
        if close:
            problems.append(f"{len(close)} frames for the ring near the mode write in cycle "
                            f"{write}")

    # The tick phase of the table is free, so an entry whose age at a copy falls between
    # F and F + 1 ticks may be live or not. No copy may come that close.
    if forget_cycles:
        low, high = forget_cycles - BAND_MARGIN, forget_cycles + plan.tick + BAND_MARGIN
        for pair in plan.pairs:
            ends = [first[(item.port, item.frame.index)].last
                    for item in pair["frames"].values()]
            if len(ends) == 2 and low < abs(ends[0] - ends[1]) < high:
                problems.append(f"pair {pair['number']} skew {abs(ends[0] - ends[1])} is "
                                f"undecided")
        for item in plan.frames_of(("return", "late_return")):
            if low < return_delay(bench, item) < high:
                problems.append(f"a return came {return_delay(bench, item)} cycles after its "
                                f"frame, undecided")
    return problems


def return_delay(bench, item):
    """Cycles from the last beat of a frame of the node to the last beat of its return."""
    source = item.extra
    return bench.log.completed(item.port, item.frame.index).last - \
        bench.log.completed(source.port, source.frame.index).last


def pair_skews(bench, plan):
    first = {(record.port, record.index): record.last for record in bench.log.txq}
    skews = []
    for pair in plan.pairs:
        ends = [first.get((item.port, item.frame.index)) for item in pair["frames"].values()]
        if len(ends) == 2 and None not in ends:
            skews.append(abs(ends[0] - ends[1]))
    return skews


# Line rate on all ten ports with own frames, ring traffic and aging

MIX_TICK = 128
MIX_FORGET = 40
MIX_DURATION = 36_000
MIX_VARIANTS = {
    "hsr": [(0, rm.MODE_HSR)],
    "prp": [(0, rm.MODE_PRP)],
    "switch": [(0, rm.MODE_HSR), (9_000, rm.MODE_PRP), (16_000, rm.MODE_HSR),
               (24_000, rm.MODE_OFF), (27_000, rm.MODE_HSR), (31_000, rm.MODE_PRP)],
}


@pytest.mark.parametrize("seed", [1, 2, 3])
@pytest.mark.parametrize("variant", sorted(MIX_VARIANTS))
def test_line_rate_ring_mix(request, variant, seed):
    """All ten ports at 1 Gb/s both ways with no egress port oversubscribed. Edge ports send
    frames for the ring, most of them short, beside edge-to-edge traffic. The interlinks
    bring back every frame the node sent in HSR mode, on the other interlink, most within
    the forget time and some after it, together with peer pairs at skews from 0 cycles to
    just inside the forget time, lone copies and plain frames. The table ages with a short
    tick, so entries expire and the sweep clears them all through the run. In the switch
    variant RED_CTRL.MODE changes six times under traffic. Everything is checked against
    the model, the ingress ports must never stall and no entry may be evicted."""
    name = request.node.name.replace("[", "_").replace("]", "")
    bench = AgingBench(name, seed)
    windows = MIX_VARIANTS[variant]
    rng = random.Random(0x3A00 + 16 * seed + sorted(MIX_VARIANTS).index(variant))
    forget_cycles = MIX_FORGET * MIX_TICK
    plan = LoadPlan(rng, MIX_DURATION, windows, live=forget_cycles - 400,
                    late=(forget_cycles + MIX_TICK + 400, forget_cycles + 3000),
                    tick=MIX_TICK, forget=forget_cycles)
    plan.plan_edges()
    plan.plan_interlinks()

    bench.cfg(rm.RED_CTRL, windows[0][1])
    bench.cfg(rm.HOLDOFF, 0)
    bench.set_aging(MIX_TICK, MIX_FORGET)
    bench.pace_all("line")
    for port in range(rm.NUM_PORTS):
        bench.stim.ready(port, "line")
    bench.wait(RESET_TICK + 4 * MIX_TICK)
    marks, model_dup = run_plan(bench, plan, windows)
    bench.run()

    bench.problems += plan_problems(bench, plan, windows, forget_cycles)
    bench.problems += egress_problems(bench)
    bench.problems += read_problems(bench, marks, model_dup)
    bench.check_no_stall()

    # In HSR mode alone every return inside the forget time is an own frame
    items = plan.frames_of(("return", "late_return"))
    inside = [item.frame for item in items
              if return_delay(bench, item) < forget_cycles - BAND_MARGIN]
    beyond = [item.frame for item in items
              if return_delay(bench, item) > forget_cycles + MIX_TICK + BAND_MARGIN]
    removed = outcome_count(bench, inside, "own")
    if windows == MIX_VARIANTS["hsr"]:
        if removed != len(inside) or outcome_count(bench, beyond, "own"):
            bench.problems.append(f"model removes {removed} of {len(inside)} returns inside "
                                  f"the forget time and "
                                  f"{outcome_count(bench, beyond, 'own')} beyond it")
        if len(inside) < 0.8 * len(items) or len(beyond) < 0.05 * len(items):
            bench.problems.append(f"{len(inside)} returns inside the forget time and "
                                  f"{len(beyond)} beyond it, of {len(items)}")
    skews = pair_skews(bench, plan)
    key = f"{variant}{seed}"
    figure(f"ring_mix_{key}_frames_in", len(bench.log.txq), "frames")
    figure(f"ring_mix_{key}_frames_out", sum(1 for rx in bench.log.rx if not rx.abort), "frames")
    figure(f"ring_mix_{key}_numbered", plan.numbers, "frames")
    figure(f"ring_mix_{key}_own_removed", removed, "returns")
    figure(f"ring_mix_{key}_returns_beyond_forget", len(beyond), "returns")
    figure(f"ring_mix_{key}_pairs", len(skews), "pairs")
    figure(f"ring_mix_{key}_pairs_within_3", sum(1 for skew in skews if skew <= 3), "pairs")
    figure(f"ring_mix_{key}_skew_max", max(skews, default=-1), "cycles")
    figure(f"ring_mix_{key}_stall_max", max(bench.log.stall.values(), default=-1), "cycles")
    assert sum(1 for skew in skews if skew <= 3) >= 5, "too few pairs within 3 cycles"
    assert plan.numbers >= 200, f"only {plan.numbers} frames numbered"
    bench.check()


# Line rate with the table 75% occupied

OCCUPIED = 3072
OCCUPIED_DURATION = 30_000
OCCUPIED_LIVE = 3000


def preload(bench, mode, count, rng):
    """Lone copies of count peer frames at full stream rate, copy A of each on interlink A or
    copy B on interlink B, for four edge ports each. Their entries stay for the whole run."""
    for number in range(count):
        port = INTERLINKS[number % 2]
        sa = mac_text(0x024B46D00000 | number)
        data = peer_copies(mode, sa, rng.getrandbits(16), 66, number, tag=PRELOAD_TAG)[port]
        edge = (number // 2) % 4 + 4 * (port - INTERLINK_A)
        bench.tx(port, data, 1 << edge)


@pytest.mark.parametrize("mode", [rm.MODE_HSR, rm.MODE_PRP], ids=["hsr", "prp"])
def test_line_rate_occupied_table(request, mode):
    """The table is first filled with lone copies so that, with every key the load then
    adds, it holds at most 3,072 live entries (75%) and nothing expires. Then the line-rate
    mix of the ring test runs on all ten ports: frames for the ring, their returns, peer
    pairs, lone copies and edge-to-edge traffic. No duplicate may be delivered, no frame
    falsely discarded and no live entry evicted."""
    name = request.node.name.replace("[", "_").replace("]", "")
    bench = AgingBench(name, 1)
    windows = [(0, mode)]
    rng = random.Random(0x3B00 + mode)
    plan = LoadPlan(rng, OCCUPIED_DURATION, windows, live=OCCUPIED_LIVE)
    plan.plan_edges()
    plan.plan_interlinks()
    added = len(plan.pairs) + plan.counter["lone"]
    if mode == rm.MODE_HSR:
        added += plan.numbers + plan.counter["carried"]
    preloaded = OCCUPIED - added

    bench.cfg(rm.RED_CTRL, mode)
    bench.cfg(rm.HOLDOFF, 0)
    for port in range(rm.NUM_PORTS):
        bench.stim.ready(port, "line")
    for port in INTERLINKS:
        bench.pace(port, "full")
    bench.wait(400)
    preload(bench, mode, preloaded, rng)
    bench.sync()
    # The MAC models keep their line time through a full-rate phase, so the line phase can
    # start together on all ports only once that time has passed
    bench.wait(-(-preloaded // 2) * (66 + OVERHEAD) * BYTE // SUB)
    bench.rd(rm.DDT_OVERFLOW, check=False)
    loaded_mark = len(bench.apb) - 1
    bench.pace_all("line")
    marks, model_dup = run_plan(bench, plan, windows)
    bench.run()

    live = len(bench.model.table)
    floor = OCCUPIED - 40 if mode == rm.MODE_HSR else preloaded + plan.counter["lone"]
    if not floor <= live <= OCCUPIED:
        bench.problems.append(f"model holds {live} entries at the end, the plan intends "
                              f"{floor} to {OCCUPIED}")
    bench.problems += plan_problems(bench, plan, windows, None)
    bench.problems += egress_problems(bench)
    bench.problems += read_problems(bench, marks, model_dup)
    if bench.log.apb[loaded_mark].data:
        bench.problems.append(f"DDT_OVERFLOW {bench.log.apb[loaded_mark].data} after the "
                              f"preload")
    bench.check_no_stall()
    returns = [item.frame for item in plan.frames_of(("return",))]
    removed = outcome_count(bench, returns, "own")
    if mode == rm.MODE_HSR and removed != len(returns):
        bench.problems.append(f"model removes {removed} of {len(returns)} returns")
    key = MODE_NAME[mode]
    figure(f"occupied_{key}_preloaded", preloaded, "entries")
    figure(f"occupied_{key}_live_at_end", live, "entries")
    figure(f"occupied_{key}_stash_used", bench.log.apb[marks["stash"]].data, "entries")
    figure(f"occupied_{key}_own_removed", removed, "returns")
    figure(f"occupied_{key}_pairs", len(pair_skews(bench, plan)), "pairs")
    figure(f"occupied_{key}_stall_max", max(bench.log.stall.values(), default=-1), "cycles")
    bench.check()


# Short frames at the full stream rate

FULL_SEGMENTS = 10
FULL_ROUNDS = 16


def returns_of(bench, sent, mode, dest_of):
    """Both returns of every numbered frame in sent, as (seq, data) in any order of numbers.
    In HSR mode they go on round the ring; otherwise they go nowhere."""
    for seq, data in sent:
        for left in INTERLINKS:
            port = OTHER[left]
            dest = dest_of(port) if mode == rm.MODE_HSR else 0
            yield port, bench.tx(port, returned(data, seq, left), dest)


@pytest.mark.parametrize("seed", [1, 2])
@pytest.mark.parametrize("mode", [rm.MODE_HSR, rm.MODE_PRP], ids=["hsr", "prp"])
def test_full_rate_short_frames(request, mode, seed):
    """All ten ports at the full stream rate with 60- to 64-byte frames, in segments of 16
    rounds whose frames end in one cycle on every edge port. In the first round of each
    segment all eight edge ports send to both interlinks, while both interlinks bring the
    two copies of a peer frame in the same cycle. In the other rounds half the edge ports
    send to the other half, a different half each round, so an edge port gets one frame in
    two rounds, and the interlinks bring back the frames of the segment before. PRP mode
    runs the same frames, with the returns going nowhere, as the case without own posts.
    No frame may be lost or delivered twice, and every return in HSR mode is removed."""
    name = request.node.name.replace("[", "_").replace("]", "")
    bench = AgingBench(name, seed)
    rng = random.Random(0x3C00 + 16 * seed + mode)
    bench.cfg(rm.RED_CTRL, mode)
    bench.cfg(rm.HOLDOFF, 0)
    bench.pace_all("full")
    bench.wait(400)

    numbers = 0
    pending = []
    returns = []
    pairs = []
    counts = defaultdict(int)
    for segment in range(FULL_SEGMENTS + 1):
        owed = pending
        pending = []
        last = segment == FULL_SEGMENTS
        for number in range(FULL_ROUNDS):
            size = rng.choice((60, 60, 61, 62, 64))
            index = segment * FULL_ROUNDS + number
            if last:
                break
            if number == 0:
                for port in EDGE:
                    data = own_frame(size, port, index)
                    bench.tx(port, data, TO_RING)
                    pending.append((numbers, data))
                    numbers += 1
                sa, seq = mac_text(0x024B46EC0000 | index), index
                copies = peer_copies(mode, sa, seq, 66, index)
                target = 2 * rng.randrange(4)
                for port in INTERLINKS:
                    ring = 1 << OTHER[port] if mode == rm.MODE_HSR else 0
                    pairs.append(bench.tx(port, copies[port], 1 << target | ring))
                continue
            shift = 2 * rng.randint(1, 3)
            for port in EDGE:
                if port % 2 == number % 2:
                    bench.tx(port, frames.plain(size, port, index, tag=EDGE_TAG),
                             1 << (port + shift) % rm.NUM_EDGE)
                    counts["edge"] += 1
                else:
                    bench.tx(port, filler(size, port, index), 0)
        ring_dest = lambda port: 1 << OTHER[port]
        for port, frame in returns_of(bench, owed, mode, ring_dest):
            returns.append(frame)
        bench.sync()
        bench.drain(60)
    marks, model_dup = final_reads(bench)
    bench.run()

    bench.problems += egress_problems(bench)
    bench.problems += read_problems(bench, marks, model_dup)
    removed = outcome_count(bench, returns, "own")
    if mode == rm.MODE_HSR and removed != len(returns):
        bench.problems.append(f"model removes {removed} of {len(returns)} returns")
    key = f"{MODE_NAME[mode]}{seed}"
    figure(f"full_short_{key}_own_removed", removed, "returns")
    figure(f"full_short_{key}_numbered", numbers, "frames")
    for port in range(rm.NUM_PORTS):
        figure(f"full_short_{key}_stall_{port}", bench.log.stall.get(port, -1), "cycles")
    bench.check()


# A lossless edge frame behind frames that wait for a post credit

LOSSLESS_TRIALS = 6
IDLE_PORT = 7


@pytest.mark.parametrize("goose_dest", ["edge", "ring"])
@pytest.mark.parametrize("pace,rounds,mode", [("full", 1, "hsr"), ("full", 6, "hsr"),
                                              ("full", 9, "hsr"), ("full", 12, "hsr"),
                                              ("full", 30, "hsr"), ("line", 12, "hsr"),
                                              ("mac", 12, "hsr"), ("full", 12, "prp")])
def test_lossless_behind_post_wait(bench, pace, rounds, mode, goose_dest):
    """Edge ports 0 to 6 send rounds of 60-byte frames to both interlinks,
    ending in one cycle, and port 0 then sends a GOOSE frame to idle port 7, or to port 7
    and both interlinks. At the full stream rate seven posts a round outrun the table, so
    from a few rounds on port 0's last frames for the ring wait for a post credit with the
    GOOSE frame behind them. At 1 Gb/s the credits always suffice. The GOOSE frame must
    leave idle port 7 within the latency limit. PRP mode, where nothing posts, is the case
    without credits. Thirty rounds leave more frames of port 0 waiting than the pipeline
    can hold beside the port."""
    bench.cfg(rm.RED_CTRL, rm.MODE_HSR if mode == "hsr" else rm.MODE_PRP)
    bench.cfg(rm.HOLDOFF, 0)
    bench.pace_all(pace)
    bench.wait(400)
    cases = []
    senders = range(IDLE_PORT)
    for trial in range(LOSSLESS_TRIALS):
        for number in range(rounds):
            for port in senders:
                bench.tx(port, own_frame(60, port, trial * rounds + number), TO_RING)
        goose = goose_like(60 + 4 * (trial % 2), 0, trial, EDGE_TAG)
        dest = 1 << IDLE_PORT | (TO_RING if goose_dest == "ring" else 0)
        cases.append((bench.tx(0, goose, dest), goose))
        bench.sync()
        bench.drain(300)
    bench.settle()
    bench.run()
    bench.check_pacing(pace)

    out = sent_frames(bench.log, IDLE_PORT)
    latencies = []
    for position, (frame, goose) in enumerate(cases):
        arrival = bench.log.completed(0, frame.index)
        if arrival is None or position >= len(out) or out[position].data != goose:
            bench.problems.append(f"GOOSE {position} not delivered in order on port {IDLE_PORT}")
            continue
        latencies.append(out[position].first - arrival.last)
    worst = max(latencies, default=-1)
    if worst > LATENCY_LIMIT:
        bench.problems.append(Miss("latency", f"GOOSE to idle port {IDLE_PORT} left up to "
                                   f"{worst} cycles after its last byte, limit "
                                   f"{LATENCY_LIMIT}: {latencies}"))
    figure(f"post_wait_goose_{goose_dest}_{mode}_{pace}{rounds}_max", worst, "cycles")
    figure(f"post_wait_goose_{goose_dest}_{mode}_{pace}{rounds}_stall_max",
           max(bench.log.stall.values(), default=-1), "cycles")
    bench.finish()


# A parked frame that shares its class with a lossless frame behind it

MEET_ROUNDS = 12
MEET_TRIALS = 4
MEET_CLASS = 4
ROUND_CYCLES = 15


def meet_load(bench, senders, rounds, trial, last=None):
    """Ports 1 to 7 send rounds of 60-byte frames to both interlinks at the full stream rate,
    ending in one cycle, so that frames wait for post credits. Port 0 waits for the rounds
    but the last, so its frames end with them. Egress port 7 stays idle."""
    for number in range(rounds):
        for port in senders:
            if last and number == rounds - 1:
                data = last(port, trial * rounds + number)
            else:
                data = own_frame(60, port, trial * rounds + number)
            bench.tx(port, data, TO_RING)
    bench.wait((rounds - 1) * ROUND_CYCLES)


def sv_like(size, port, index, tag):
    return frames.plain(size, port, index, tag=tag, da=frames.SV_DA, ethertype=frames.ETYPE_SV)


def leaves(bench, data, port):
    found = [record for record in sent_frames(bench.log, port) if record.data == data]
    return found[0] if len(found) == 1 else None


@pytest.mark.parametrize("case", ["class", "lossless"])
def test_lossless_meets_parked_frame(bench, case):
    """Port 0 parks frames for the ring and then sends a lossless frame to idle port 7 that
    must not pass them.

    class: a best-effort frame of class 4 for the ring and port 7 is parked, LOSSLESS is
    written during it to make class 4 lossless, and a class 4 frame to port 7 follows. It
    shares its class with the parked frame, so it waits, and port 7 sends the two in
    arrival order.

    lossless: ports 1 to 7 end their rounds with a GOOSE frame for the ring, and port 0
    sends a frame for the ring, a GOOSE frame for the ring and an SV frame to port 7. The
    GOOSE frames all wait for credits as lossless frames, oldest port first, so port 0's
    GOOSE frame is still parked when the SV frame arrives, and the SV frame waits for it.

    The lossless frame to port 7 must leave within the latency limit of its last byte in,
    or of the end of the parked frame on port 7 when that is later."""
    bench.cfg(rm.RED_CTRL, rm.MODE_HSR)
    bench.cfg(rm.HOLDOFF, 0)
    bench.pace_all("full")
    bench.wait(400)
    senders = range(1, rm.NUM_EDGE)
    lossless_reset = 1 << 5 | 1 << 6
    cases = []
    for trial in range(MEET_TRIALS):
        index = 2 * trial
        if case == "class":
            meet_load(bench, senders, MEET_ROUNDS, trial)
            vlan = (MEET_CLASS, 100 + trial)
            ahead = own_frame(60 + 4 * (trial % 2), 0, 0x200 + index, vlan=vlan)
            bench.tx(0, ahead, TO_RING | 1 << IDLE_PORT)
            bench.stim.beat(0, 8)
            bench.cfg(rm.LOSSLESS, lossless_reset | 1 << MEET_CLASS)
            behind = frames.plain(60, 0, 0x200 + index + 1, tag=EDGE_TAG, vlan=vlan)
            frame = bench.tx(0, behind, 1 << IDLE_PORT)
            bench.sync()
            bench.cfg(rm.LOSSLESS, lossless_reset)
        else:
            meet_load(bench, senders, MEET_ROUNDS, trial,
                      last=lambda port, number: goose_like(60, port, number, OWN_TAG))
            bench.tx(0, own_frame(60, 0, 0x200 + index), TO_RING)
            bench.tx(0, goose_like(60 + 4 * (trial % 2), 0, 0x200 + index, EDGE_TAG), TO_RING)
            ahead = None
            behind = sv_like(60, 0, 0x200 + index + 1, EDGE_TAG)
            frame = bench.tx(0, behind, 1 << IDLE_PORT)
        cases.append((frame, ahead, behind))
        bench.sync()
        bench.drain(300)
    bench.settle()
    bench.run()

    latencies = []
    for frame, ahead, behind in cases:
        second = leaves(bench, behind, IDLE_PORT)
        arrival = bench.log.completed(0, frame.index)
        if second is None or arrival is None:
            bench.problems.append(f"frame {frame.index} not delivered once on port {IDLE_PORT}")
            continue
        start = arrival.last
        if ahead is not None:
            first = leaves(bench, ahead, IDLE_PORT)
            if first is None or second.first < first.first:
                bench.problems.append(f"frame {frame.index} left port {IDLE_PORT} ahead of the "
                                      f"parked frame of its class")
                continue
            start = max(start, first.last)
        latencies.append(second.first - start)
    worst = max(latencies, default=-1)
    if worst > LATENCY_LIMIT:
        bench.problems.append(Miss("latency", f"lossless frame to idle port {IDLE_PORT} left "
                                   f"up to {worst} cycles late, limit {LATENCY_LIMIT}: "
                                   f"{latencies}"))
    figure(f"park_meet_{case}_max", worst, "cycles")
    bench.finish()


# Post credits given back on every path a frame can take

class KeepBench(AgingBench):
    """Counts a frame with a partial tkeep on a middle beat by its enabled bytes, as the
    specification defines the length of a frame."""

    def _apply_frame(self, frame):
        if not frame.bad_keep or -(-len(frame.data) // 4) < 3:
            return super()._apply_frame(frame)
        mode = self.frame_mode.get((frame.port, frame.index))
        before = len(self.model.outcomes)
        self.model.rx_frame(frame.port, frame.data, frame.dest, error=frame.error, framing=True,
                            rx_bytes=len(frame.data) - 1, mode=mode)
        if len(self.model.outcomes) > before:
            self.outcome_of[(frame.port, frame.index)] = self.model.outcomes[-1]


CHECK_ROUNDS = 3


def check_burst(bench, sent, base):
    """Every edge port sends CHECK_ROUNDS frames for the ring at the full stream rate,
    ending in one cycle, more posts than there are credits. Credits lost earlier would
    leave these frames waiting for ever, and extra credits would overrun the post queue."""
    for number in range(CHECK_ROUNDS):
        for port in EDGE:
            data = own_frame(60, port, base + number)
            bench.tx(port, data, TO_RING)
            sent.append(data)
    bench.sync()
    bench.drain(200)


def ring_returns(bench, sent, carried):
    """Our frames back from the ring on the other interlink, and the carried frames again
    on both interlinks towards port 5."""
    returns = []
    for seq, data in enumerate(sent):
        for left in INTERLINKS:
            returns.append(bench.tx(OTHER[left], returned(data, seq, left), 1 << left))
    carried_returns = []
    for data in carried:
        for port in INTERLINKS:
            carried_returns.append(bench.tx(port, data, 1 << 5))
    return returns, carried_returns


def test_credit_return_paths(request):
    """In HSR mode, edge frames that could post an own entry (bound for an interlink) end
    every way the pipeline allows: with the error flag, short, long, with bad tkeep, cut
    by a start bit, with receive disabled, with the interlinks masked by FWD_MASK,
    refused at the start, out of pool, removed by the hold-off, and refused at the end by
    a full interlink queue. Each kind is sent more often than there are credits, and after
    each kind a burst of posting frames must still pass. At the end the ring brings back
    every frame the interlinks sent and every carried frame, and the model decides which
    are own frames."""
    name = request.node.name
    bench = KeepBench(name, 1)
    bench.cfg(rm.RED_CTRL, rm.MODE_HSR)
    bench.cfg(rm.HOLDOFF, 0)
    bench.pace_all("full")
    bench.wait(400)
    sent = []
    carried = []
    counter = iter(range(1, 10_000))

    def per_port(make, dest=TO_RING, setup=(), restore=(), **flags):
        for addr, value in setup:
            bench.cfg(addr, value)
        for _ in range(3):
            for port in EDGE:
                bench.tx(port, make(port, next(counter)), dest, **flags)
        bench.sync()
        bench.drain(200)
        for addr, value in restore:
            bench.cfg(addr, value)
        check_burst(bench, sent, next(counter) * 8)

    def ring_frame(port, number, size=100):
        return own_frame(size, port, number)

    per_port(ring_frame, error=True)
    per_port(lambda port, number: ring_frame(port, number)[:rm.MIN_LEN - 8])
    per_port(lambda port, number: ring_frame(port, number, 1530))
    per_port(ring_frame, bad_keep=True)
    for _ in range(3):
        for port in EDGE:
            bench.cut(port, ring_frame(port, next(counter)), 5, TO_RING)
            bench.tx(port, frames.plain(64, port, next(counter), tag=FILL_TAG), 1 << port)
    bench.sync()
    bench.drain(200)
    check_burst(bench, sent, next(counter) * 8)

    # Receive disabled, and interlinks outside the forwarding mask
    ctrl = [(rm.port_reg(port, rm.PORT_CTRL), rm.RX_EN | rm.TX_EN | rm.TRUST) for port in EDGE]
    disabled = [(addr, value & ~rm.RX_EN) for addr, value in ctrl]
    per_port(ring_frame, setup=disabled, restore=ctrl)
    masked = [(rm.port_reg(port, rm.FWD_MASK), EDGE_MASK) for port in EDGE]
    unmasked = [(rm.port_reg(port, rm.FWD_MASK), (1 << rm.NUM_PORTS) - 1) for port in EDGE]
    per_port(ring_frame, setup=masked, restore=unmasked)
    per_port(ring_frame, dest=TO_RING | 1 << 7, setup=masked, restore=unmasked)

    # Refused at the start, then out of pool in mid-frame
    pools = [(rm.GUAR_SIZE, 32), (rm.SHARED_SIZE, 704)]
    per_port(lambda port, number: ring_frame(port, number, 200),
             setup=[(rm.SHARED_SIZE, 0), (rm.GUAR_SIZE, 0)], restore=pools)
    per_port(lambda port, number: ring_frame(port, number, 200),
             setup=[(rm.SHARED_SIZE, 0), (rm.GUAR_SIZE, 1)], restore=pools)

    # Hold-off: no interlink left, or an edge port only
    holdoff = [(rm.HOLDOFF, 200)]
    per_port(ring_frame, setup=holdoff, restore=[(rm.HOLDOFF, 0)])
    per_port(ring_frame, dest=TO_RING | 1 << 7, setup=holdoff, restore=[(rm.HOLDOFF, 0)])

    # Full interlink queues: frames that carry their own tag from one port at line rate,
    # kept until the queues pass their threshold, then refused at the end. A stopped
    # egress port still takes the first frame out of its queue, so the model holds the
    # interlinks only from that frame on.
    for port in INTERLINKS:
        bench.stim.ready(port, "off")
    bench.cfg(rm.ALPHA, 0)
    bench.pace(0, "line")
    first = len(bench.stim.frames[0])

    def hold_interlinks(model):
        for port in INTERLINKS:
            model.hold(port, True)

    bench.at_log(lambda log: (log.completed(0, first).last, 1), hold_interlinks)
    for number in range(110):
        data = carried_frame(66, 0, 0x4000 + number, 0x6000 + number, rm.MODE_HSR)
        dest = TO_RING | (1 << 3 if number % 2 else 0)
        bench.tx(0, data, dest)
        carried.append(data)
    bench.sync()
    bench.drain(200)
    bench.release(INTERLINK_A)
    bench.release(INTERLINK_B)
    bench.drain(500)
    bench.cfg(rm.ALPHA, 3)
    bench.pace(0, "full")
    check_burst(bench, sent, next(counter) * 8)

    # The ring brings everything back
    returns, carried_returns = ring_returns(bench, sent, carried)
    bench.sync()
    bench.drain(500)
    marks, model_dup = final_reads(bench)
    bench.run()

    bench.problems += egress_problems(bench)
    bench.problems += read_problems(bench, marks, model_dup)
    removed = outcome_count(bench, returns, "own")
    if removed != len(returns):
        bench.problems.append(f"model removes {removed} of {len(returns)} returns of the "
                              f"check bursts")
    kept_carried = outcome_count(bench, carried_returns, "own")
    if not 0 < kept_carried < len(carried_returns):
        bench.problems.append(f"{kept_carried} of {len(carried_returns)} carried returns "
                              f"removed, the queues never filled")
    figure("credit_paths_checked_frames", len(sent), "frames")
    figure("credit_paths_carried_removed", kept_carried, "returns")
    figure("credit_paths_stall_max", max(bench.log.stall.values(), default=-1), "cycles")
    bench.check()


# Reset while posts wait for the table

@pytest.mark.parametrize("cycles", [2, 9, 14])
@pytest.mark.parametrize("round_cut", [2, 5])
def test_reset_with_posts_waiting(request, round_cut, cycles):
    """All eight edge ports send rounds of frames that carry their own HSR tag to both
    interlinks at the full stream rate, so posts queue for the table and frames wait for
    credits. The block is reset inside one round, and the MACs go on with the rounds left
    once the table is clear. Then every edge port sends untagged frames to the ring, which
    take the numbers from 0 again. The ring brings back every frame that left an
    interlink: returns of frames posted after the reset must be removed, and the model
    decides for the carried frames, whose entries from before the reset are gone."""
    name = request.node.name.replace("[", "_").replace("]", "")
    bench = AgingBench(name, 1)

    def configure():
        bench.cfg(rm.RED_CTRL, rm.MODE_HSR)
        bench.cfg(rm.HOLDOFF, 0)
        bench.pace_all("full")

    configure()
    bench.wait(400)
    carried = []
    for number in range(8):
        for port in EDGE:
            data = carried_frame(66, port, number, 0x7000 + 8 * number + port, rm.MODE_HSR)
            bench.tx(port, data, TO_RING)
            carried.append(data)
    bench.wait(round_cut * 17 + cycles)
    bench.stim.reset(10)
    bench.apb.append(("act", lambda model: model.reset(), None, None))
    configure()
    bench.wait(400)
    bench.sync()
    bench.drain(300)

    sent = []
    for number in range(4):
        for port in EDGE:
            data = own_frame(60, port, 0x100 + number)
            bench.tx(port, data, TO_RING)
            sent.append(data)
    bench.sync()
    bench.drain(300)
    returns, carried_returns = ring_returns(bench, sent, carried)
    bench.sync()
    bench.drain(300)
    marks, model_dup = final_reads(bench)
    bench.stim.end()
    log = sim.run(bench.stim, bench.name, seed=bench.seed)
    bench.log = log

    reset = log.resets[1]
    cut = bench.replay_after_reset(reset)
    bench.problems += egress_problems(bench, (reset.last, 1 << 62))
    bench.problems += read_problems(bench, marks, model_dup)
    removed = outcome_count(bench, returns, "own")
    if removed != len(returns):
        bench.problems.append(f"model removes {removed} of {len(returns)} returns")
    carried_removed = outcome_count(bench, carried_returns, "own")
    if not 0 < carried_removed < len(carried_returns):
        bench.problems.append(f"{carried_removed} of {len(carried_returns)} carried returns "
                              f"removed, the reset missed the rounds")
    figure(f"reset_posts_{round_cut}_{cycles}_cut", len(cut), "frames")
    figure(f"reset_posts_{round_cut}_{cycles}_carried_removed", carried_removed, "returns")
    bench.check()


# RED_CTRL.MODE written while frames wait for post credits

MODE_CHANGES = [(rm.MODE_HSR, rm.MODE_PRP), (rm.MODE_PRP, rm.MODE_HSR),
                (rm.MODE_HSR, rm.MODE_OFF), (rm.MODE_OFF, rm.MODE_HSR)]
CHANGE_WAITS = range(8, 60, 4)
WAIT_SIZE = 66


def change_name(change):
    return f"{MODE_NAME[change[0]]}_to_{MODE_NAME[change[1]]}"


@pytest.mark.parametrize("change", MODE_CHANGES, ids=change_name)
def test_mode_change_while_posts_wait(request, change):
    """At the full stream rate all eight edge ports send two rounds of frames to both
    interlinks, ending in one cycle, half of them untagged and half carrying their own HSR
    tag, so in HSR mode sixteen frames could post and some wait for a credit. Four rounds
    of edge-to-edge frames follow. RED_CTRL.MODE changes once per segment, landing from
    before the first beat of the first round to past the end of the second. Then the ring
    brings back every carried frame in HSR mode, and the model, which keeps the mode of
    each frame's first beat, decides which are own frames."""
    old, new = change
    name = request.node.name.replace("[", "_").replace("]", "")
    bench = AgingBench(name, 1)
    bench.cfg(rm.HOLDOFF, 0)
    bench.pace_all("full")
    bench.wait(400)
    carried = []
    heads = []
    for segment, wait in enumerate(CHANGE_WAITS):
        bench.cfg(rm.RED_CTRL, old)
        bench.wait(20)
        batch = []
        # A lead frame on every port, so the write can land ahead of the first round
        for port in EDGE:
            bench.tx(port, filler(64, port, 0x400 + segment), 0)
        heads.append(len(bench.stim.frames[0]))
        for number in range(2):
            for port in EDGE:
                index = 8 * segment + number
                if (port + number) % 2:
                    data = carried_frame(WAIT_SIZE, port, index, 0x5000 + 16 * segment +
                                         8 * number + port, rm.MODE_HSR)
                    batch.append(data)
                else:
                    data = own_frame(WAIT_SIZE, port, index)
                bench.tx(port, data, TO_RING)
        for number in range(2, 6):
            shift = 2 * (1 + (segment + number) % 3)
            for port in EDGE:
                index = 8 * segment + number
                if port % 2 == number % 2:
                    bench.tx(port, frames.plain(WAIT_SIZE, port, index, tag=EDGE_TAG),
                             1 << (port + shift) % rm.NUM_EDGE)
                else:
                    bench.tx(port, filler(WAIT_SIZE, port, index), 0)
        bench.wait(wait)
        bench.cfg(rm.RED_CTRL, new)
        bench.sync()
        bench.drain(100)
        bench.cfg(rm.RED_CTRL, rm.MODE_HSR)
        for data in batch:
            for port in INTERLINKS:
                carried.append(bench.tx(port, data, 1 << 5))
        bench.sync()
        bench.drain(100)
    marks, model_dup = final_reads(bench)
    bench.run()

    bench.problems += egress_problems(bench)
    bench.problems += read_problems(bench, marks, model_dup)
    # The writes must reach from before the first beat of the rounds to past the second
    writes = [record.cycle for record in bench.log.writes() if record.addr == rm.RED_CTRL]
    landed = [write - bench.log.completed(0, head).first
              for write, head in zip(writes[1::3], heads)]
    if min(landed) >= 0 or max(landed) < 2 * -(-WAIT_SIZE // 4):
        bench.problems.append(f"mode writes landed at {landed} only")
    removed = outcome_count(bench, carried, "own")
    modes = Counter(MODE_NAME[mode] for (port, index), mode in bench.frame_mode.items()
                    if port in EDGE)
    if not 0 < removed < len(carried):
        bench.problems.append(f"{removed} of {len(carried)} carried returns removed, the "
                              f"write never split the rounds")
    figure(f"mode_wait_{change_name(change)}_offsets", f"{min(landed)}..{max(landed)}",
           "cycles")
    figure(f"mode_wait_{change_name(change)}_carried_removed", removed, "returns")
    figure(f"mode_wait_{change_name(change)}_edge_modes", dict(modes), "frames")
    figure(f"mode_wait_{change_name(change)}_stall_max",
           max(bench.log.stall.values(), default=-1), "cycles")
    bench.check()
