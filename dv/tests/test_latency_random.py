# Target 4 on random rounds: lossless frames ending together toward idle ports

import random
from collections import defaultdict
from dataclasses import dataclass, field

import pytest

import frames
import kf_regmap as rm
from conftest import PACINGS, Miss
from test_targets import (BUSY_LINE_LIMIT, COLLISION_OFFSETS, COLLISION_SIZE, COLLISION_START,
                          ELIGIBLE_LIMIT, LATENCY_LIMIT, MAX_EGRESS_BYTES, cells, figure,
                          first_cell_banks, goose_like, pick_window)

# Ingress MAC pacing, as the testbench paces a line: 16/25 of a cycle per byte time
BYTE_SUBCYCLES = 16
SUBCYCLES = 25
WIRE_OVERHEAD = 24
PREAMBLE_FCS = 12
BEAT_BYTES = 4
MIN_STREAM = 60
MAX_UNTAGGED = 1518
MAX_TAGGED = 1522
REDUNDANT_HEADER = 6

# A busy port whose MAC takes a beat every cycle, as in test_busy_port_latency
BUSY_FULL_LIMIT = LATENCY_LIMIT + -(-MAX_EGRESS_BYTES // BEAT_BYTES) + 2
BEST_EFFORT_PRIOS = (0, 1, 2, 3, 4, 7)
TAG_BEST_EFFORT = 0x900
TAG_LOSSLESS = 0x980
ROUNDS = 20

SCENARIOS = {
    "off-spread": (rm.MODE_OFF, False),
    "off-one-bank": (rm.MODE_OFF, True),
    "prp-one-bank": (rm.MODE_PRP, True),
    "hsr-spread": (rm.MODE_HSR, False),
    "hsr-one-bank": (rm.MODE_HSR, True),
    # PRP and HSR in turn, RED_CTRL written while the frames of each round are in flight
    "both-one-bank": (None, True),
}
SEEDS = (1, 2)
INTERLINKS = (rm.NUM_EDGE, rm.NUM_EDGE + 1)
TWIN_MODES = {"prp": rm.MODE_PRP, "hsr": rm.MODE_HSR}


def last_beat_cycle(before, size, pacing="line"):
    """Cycle of the last beat of a frame of size bytes, counted from the first beat slot of
    its port, when the frames of sizes before go ahead of it back to back at the line."""
    span = BYTE_SUBCYCLES * sum(length + WIRE_OVERHEAD for length in before)
    if PACINGS[pacing][0] == "mac":
        # the last beat once its bytes and the FCS are in
        tail = BYTE_SUBCYCLES * (size + PREAMBLE_FCS)
    else:
        beats = -(-size // BEAT_BYTES)
        tail = BYTE_SUBCYCLES * (size + WIRE_OVERHEAD) * (beats - 1) // beats
    return -(-(span + tail) // SUBCYCLES)


def fill_for(target, size, pacing="line"):
    """Wire bytes (frame plus overhead) ahead of a frame of size bytes that put its last beat
    exactly in cycle target."""
    if PACINGS[pacing][0] == "mac":
        tail = BYTE_SUBCYCLES * (size + PREAMBLE_FCS)
    else:
        beats = -(-size // BEAT_BYTES)
        tail = BYTE_SUBCYCLES * (size + WIRE_OVERHEAD) * (beats - 1) // beats
    fill = (SUBCYCLES * target - tail) // BYTE_SUBCYCLES
    assert fill >= 0 and -(-(BYTE_SUBCYCLES * fill + tail) // SUBCYCLES) == target
    return fill


def split_fill(rng, wire_bytes, parity):
    """Frame sizes whose wire bytes add up to wire_bytes, with an odd or even number of
    cells when parity is given, or None."""
    low = MIN_STREAM + WIRE_OVERHEAD
    high = MAX_UNTAGGED + WIRE_OVERHEAD

    def fits(sizes):
        return parity is None or sum(cells(size) for size in sizes) % 2 == parity

    if low <= wire_bytes <= high and fits([wire_bytes - WIRE_OVERHEAD]):
        return [wire_bytes - WIRE_OVERHEAD]
    for count in range(2, 8):
        if wire_bytes < count * low:
            return None
        if wire_bytes > count * high:
            continue
        # The first frame's size settles the parity, the rest share what is left evenly
        rest = count - 1
        firsts = list(range(low, high + 1))
        rng.shuffle(firsts)
        for first in firsts:
            left = wire_bytes - first
            if not rest * low <= left <= rest * high:
                continue
            share, spare = divmod(left, rest)
            sizes = [first] + [share + (index < spare) for index in range(rest)]
            sizes = [size - WIRE_OVERHEAD for size in sizes]
            if fits(sizes):
                return sizes
    return None


@dataclass
class Sending:
    port: int
    data: bytes
    dest: int
    lossless: bool = False
    marker: bytes = b""


@dataclass
class Lossless:
    marker: bytes
    senders: list
    dests: list
    size: int
    kind: str
    bank: int = None
    offset: int = 0
    indices: list = field(default_factory=list)


@dataclass
class Round:
    number: int
    mode: int
    target: int
    lossless: list
    idle: list
    busy: list
    one_bank: int = None


class Builder:
    """Stimulus of one run, with the cells each ingress port has taken so far."""

    def __init__(self, bench, rng, mode, one_bank):
        self.bench = bench
        self.rng = rng
        self.mode = mode
        self.one_bank = one_bank
        self.pacing = "line"
        self.number = 0
        self.seq = 0
        self.taken = [0] * rm.NUM_PORTS
        self.xon = rm.global_registers()[rm.XON].reset
        self.paused = []
        self.rounds = []

    def next_number(self):
        self.number += 1
        return self.number

    def send(self, sending):
        index = len(self.bench.stim.frames[sending.port])
        self.bench.tx(sending.port, sending.data, sending.dest)
        self.taken[sending.port] += cells(len(sending.data))
        return index

    # frames

    def best_effort(self, port, size, mode):
        number = self.next_number()
        redundant = (mode != rm.MODE_OFF and port >= rm.NUM_EDGE
                     and size >= MIN_STREAM + REDUNDANT_HEADER and self.rng.random() < 0.5)
        body = size - REDUNDANT_HEADER if redundant else size
        vlan = None
        if body >= 64 and self.rng.random() < 0.6:
            vlan = (self.rng.choice(BEST_EFFORT_PRIOS), self.rng.randint(1, 4094))
        if not redundant:
            return frames.plain(size, port, number, tag=TAG_BEST_EFFORT, vlan=vlan)
        inner = frames.plain(body, 0x80 + port, number, tag=TAG_BEST_EFFORT, vlan=vlan)
        return self.redundant(inner, mode, port)

    def redundant(self, inner, mode, port):
        self.seq = (self.seq + 1) & 0xFFFF
        lan = 0xA if port == rm.NUM_EDGE else 0xB
        if mode == rm.MODE_PRP:
            return frames.with_prp(inner, self.seq, lan)
        return frames.with_hsr(inner, self.seq, lan)

    def lossless_frame(self, port, size, kind):
        number = self.next_number()
        if kind == "goose":
            data = goose_like(size, port, number, TAG_LOSSLESS)
        elif kind == "sv":
            data = frames.plain(size, port, number, tag=TAG_LOSSLESS, da=frames.SV_DA,
                                ethertype=frames.ETYPE_SV)
        else:
            pcp = self.rng.choice((5, 6))
            data = frames.plain(size, port, number, tag=TAG_LOSSLESS,
                                vlan=(pcp, self.rng.randint(1, 4094)))
        return data, frames.marker(TAG_LOSSLESS, port, number)

    def twin_frames(self, size, mode):
        """Both copies of one redundant GOOSE frame from a peer, one per interlink."""
        number = self.next_number()
        inner = goose_like(size - REDUNDANT_HEADER, 0xE0, number, TAG_LOSSLESS)
        self.seq = (self.seq + 1) & 0xFFFF
        if mode == rm.MODE_PRP:
            copies = [frames.with_prp(inner, self.seq, lan) for lan in (0xA, 0xB)]
        else:
            copies = [frames.with_hsr(inner, self.seq, lan) for lan in (0xA, 0xB)]
        return copies, frames.marker(TAG_LOSSLESS, 0xE0, number)

    def size_of(self, band, least=MIN_STREAM):
        # 65 to 72 bytes, one cell whose last two words are written together
        if band == "short":
            return self.rng.randint(max(least, 65), 72)
        if band == "small":
            return self.rng.randint(max(least, 60), 200)
        if band == "large":
            return self.rng.randint(1000, MAX_UNTAGGED)
        return self.rng.choice((self.rng.randint(max(least, 60), 200),
                                self.rng.randint(max(least, 60), MAX_UNTAGGED)))

    # one round

    def round(self, number):
        rng = self.rng
        mode = self.mode if self.mode is not None else (rm.MODE_PRP, rm.MODE_HSR)[number % 2]
        ports = list(range(rm.NUM_PORTS))
        idle = sorted(rng.sample(ports, rng.randint(3, 9)))
        busy = [port for port in ports if port not in idle]
        one_bank = (number + rng.randrange(2)) % 2 if self.one_bank else None
        band = rng.choice(("short", "short", "small", "small", "mixed", "mixed", "large"))

        # Lossless frames: the idle ports split into destination groups, one sender each,
        # a twin pair from both interlinks in a redundancy mode, and frames to some busy
        # ports
        order = idle[:]
        rng.shuffle(order)
        groups = []
        while order:
            width = 1 if rng.random() < 0.8 else rng.randint(2, 4)
            groups.append(sorted(order[:width]))
            order = order[width:]
        plans = []
        senders_free = set(ports)
        edge_groups = [group for group in groups if all(port < rm.NUM_EDGE for port in group)]
        if mode != rm.MODE_OFF and edge_groups and rng.random() < 0.6:
            group = rng.choice(edge_groups)
            groups.remove(group)
            size = self.size_of(band, least=MIN_STREAM + REDUNDANT_HEADER)
            plans.append(Lossless(b"", [rm.NUM_EDGE, rm.NUM_EDGE + 1], group, size, "twin"))
            senders_free -= {rm.NUM_EDGE, rm.NUM_EDGE + 1}
        for group in groups:
            choices = [port for port in senders_free if port not in group]
            if not choices:
                continue
            sender = rng.choice(choices)
            senders_free.discard(sender)
            kind = rng.choice(("goose", "goose", "sv", "pcp"))
            least = 64 if kind == "pcp" else MIN_STREAM
            size = self.size_of(band, least)
            if kind == "pcp" and rng.random() < 0.5:
                size = min(size + 4, MAX_TAGGED)
            plans.append(Lossless(b"", [sender], group, size, kind))
        for target_port in busy:
            choices = [port for port in senders_free if port != target_port]
            if choices and rng.random() < 0.5:
                sender = rng.choice(choices)
                senders_free.discard(sender)
                plans.append(Lossless(b"", [sender], [target_port], self.size_of(band), "goose"))

        # Every lossless last beat in cycle target, a few rounds with some one to three
        # cycles off. The smallest filler ahead of each can be split into frames of an odd or
        # an even number of cells, so a bank can be chosen.
        jitter = rng.random() < 0.25
        for plan in plans:
            plan.offset = rng.randint(-3, 3) if jitter else 0
        least_fill = 2 * 129 + 2 * WIRE_OVERHEAD
        slot = max(last_beat_cycle([least_fill - WIRE_OVERHEAD], plan.size, self.pacing)
                   - plan.offset for plan in plans)
        target = slot + 4 + rng.randint(0, 60)

        # Best-effort backlog of the busy ports, so they are sending at the target cycle
        self.emit_backlog(mode, idle, busy, target)

        # Round traffic, queued in one cycle: fillers, then the lossless frame or a
        # best-effort frame ending with them, then a few frames more
        sequences = defaultdict(list)
        for plan in plans:
            if plan.kind == "twin":
                copies, plan.marker = self.twin_frames(plan.size, mode)
                pieces = list(zip(plan.senders, copies))
            else:
                data, plan.marker = self.lossless_frame(plan.senders[0], plan.size, plan.kind)
                pieces = [(plan.senders[0], data)]
            plan.bank = one_bank
            mask = sum(1 << port for port in plan.dests)
            for sender, data in pieces:
                self.plan_port(sequences, sender, target + plan.offset, data, mask, one_bank,
                               mode, idle, busy, plan.marker)
        sending_lossless = {sender for plan in plans for sender in plan.senders}
        others = [port for port in ports if port not in sending_lossless]
        for port in others:
            sinks = [dest for dest in busy if dest != port]
            if not sinks or rng.random() < 0.3:
                continue
            size = self.size_of(band)
            while last_beat_cycle([least_fill - WIRE_OVERHEAD], size, self.pacing) > target:
                size = rng.randint(MIN_STREAM, size)
            data = self.best_effort(port, size, mode)
            self.plan_port(sequences, port, target, data, 1 << rng.choice(sinks), one_bank,
                           mode, idle, busy, None)
        for port in ports:
            sinks = [dest for dest in busy if dest != port]
            for _ in range(rng.choice((0, 0, 1, 2)) if sinks else 0):
                data = self.best_effort(port, self.size_of(band), mode)
                sequences[port].append(Sending(port, data, 1 << rng.choice(sinks)))

        for port in ports:
            for sending in sequences[port]:
                index = self.send(sending)
                if sending.lossless:
                    plan = next(plan for plan in plans if plan.marker == sending.marker)
                    plan.indices.append((port, index))

        self.emit_writes(target, busy)
        self.bench.sync()
        for port, mask in self.paused:
            self.bench.pause(port, 0)
        if self.mode is None:
            # The next round's mode, written while this round's frames still leave
            self.bench.cfg(rm.RED_CTRL, (rm.MODE_PRP, rm.MODE_HSR)[(number + 1) % 2])
        self.bench.drain(150)
        self.rounds.append(Round(number, mode, target, plans, idle, busy, one_bank))

    def plan_port(self, sequences, port, end, data, mask, bank, mode, idle, busy, marker):
        """Fillers ahead of data on port so that its last beat falls in cycle end, and its
        last cell in bank when bank is given."""
        rng = self.rng
        wire = fill_for(end, len(data), self.pacing)
        parity = None
        if bank is not None:
            # Port p takes its first cell after reset from bank p mod 2, and consecutive
            # cells alternate
            last = port + self.taken[port] + cells(len(data)) - 1
            parity = (bank - last) % 2
        sizes = split_fill(rng, wire, parity)
        assert sizes is not None, f"port {port}: no filler for {wire} wire bytes"
        elapsed = []
        for size in sizes:
            data_be = self.best_effort(port, size, mode)
            ends_at = last_beat_cycle(elapsed, size, self.pacing)
            elapsed.append(size)
            # A filler may go to an idle port when it should have left well before the
            # lossless frames are in
            early = [dest for dest in idle if dest != port]
            sinks = [dest for dest in busy if dest != port]
            if early and ends_at + 60 + size // BEAT_BYTES < end - 80 and rng.random() < 0.5:
                dest = rng.choice(early)
            elif sinks:
                dest = rng.choice(sinks)
            else:
                dest = rng.choice([other for other in range(rm.NUM_PORTS) if other != port])
            sequences[port].append(Sending(port, data_be, 1 << dest))
        sequences[port].append(Sending(port, data, mask, lossless=marker is not None,
                                       marker=marker or b""))

    def emit_backlog(self, mode, idle, busy, target):
        bench = self.bench
        rng = self.rng
        for port in busy:
            bench.stim.ready(port, "off")
        for port in idle:
            bench.stim.ready(port, "on")

        # Pause some best-effort priorities on a few ports, idle ones included. An idle
        # port then holds frames it may not take.
        self.paused = []
        for port in range(rm.NUM_PORTS):
            if rng.random() < 0.35:
                prios = rng.sample(BEST_EFFORT_PRIOS, rng.randint(1, 3))
                mask = sum(1 << prio for prio in prios)
                bench.pause(port, mask)
                self.paused.append((port, mask))
        paused = dict(self.paused)

        # Enough wire bytes on every busy port to keep it sending past the target cycle,
        # from feeders taken in turn
        feeders = list(range(rm.NUM_PORTS))
        rng.shuffle(feeders)
        turn = 0
        need = (target + 120) * SUBCYCLES // BYTE_SUBCYCLES
        for port in busy:
            queued = 0
            while queued < need:
                feeder = feeders[turn % len(feeders)]
                turn += 1
                if feeder == port:
                    continue
                size = rng.randint(MIN_STREAM, MAX_UNTAGGED)
                data = self.best_effort(feeder, size, mode)
                self.send(Sending(feeder, data, 1 << port))
                if not paused.get(port, 0) & self.prio_of(data):
                    queued += len(data) + WIRE_OVERHEAD
        for port, mask in self.paused:
            if port not in idle:
                continue
            prio = rng.choice([prio for prio in BEST_EFFORT_PRIOS if mask >> prio & 1])
            for _ in range(rng.randint(1, 2)):
                feeder = rng.choice([other for other in range(rm.NUM_PORTS) if other != port])
                size = rng.randint(64, 600)
                data = frames.plain(size, feeder, self.next_number(), tag=TAG_BEST_EFFORT,
                                    vlan=(prio, rng.randint(1, 4094)))
                self.send(Sending(feeder, data, 1 << port))
        bench.sync()
        bench.wait(30)
        for port in busy:
            bench.stim.ready(port, "line")

    @staticmethod
    def prio_of(data):
        """Wire priority bit of a best-effort frame: its PCP when tagged, else 0."""
        if data[12:14] == b"\x81\x00":
            return 1 << (data[14] >> 5)
        return 1

    def emit_writes(self, target, busy):
        """Register writes and reads landing around the target cycle."""
        bench = self.bench
        rng = self.rng
        count = rng.randint(2, 6)
        bench.wait(max(1, target - 2 * count - rng.randint(0, 20)))
        for _ in range(count):
            choice = rng.randrange(7)
            if choice == 0 and busy:
                port = rng.choice(busy)
                offset = rng.choice((rm.QUANTUM01, rm.QUANTUM23, rm.QUANTUM45, rm.QUANTUM67))
                bench.cfg(rm.port_reg(port, offset),
                          rng.randint(1024, 4096) | rng.randint(1024, 4096) << 16)
            elif choice == 1:
                xoff = rng.randint(self.xon, 200)
                bench.cfg(rm.XOFF, xoff)
                self.xon = rng.randint(1, xoff)
                bench.cfg(rm.XON, self.xon)
            elif choice == 2:
                bench.cfg(rm.ALPHA, rng.randint(3, 6))
            elif choice == 3:
                bench.cfg(rm.IRQ_ENABLE, rng.randrange(16))
            elif choice == 4:
                bench.cfg(rm.MAX_LEN, rng.randint(1524, 1536))
            elif choice == 5:
                port = rng.randrange(rm.NUM_PORTS)
                bench.rd(rm.stat_reg(port, "TX_FRAMES"), check=False)
            else:
                bench.rd(rm.STATUS, check=False)
                bench.rd(rm.RED_CTRL)


def run_rounds(bench, scenario, seed, pacing="line"):
    # The pacing sets only the ingress MACs
    mode, one_bank = SCENARIOS[scenario]
    rng = random.Random(0x4A00 + 16 * seed + list(SCENARIOS).index(scenario))
    builder = Builder(bench, rng, mode, one_bank)
    builder.pacing = pacing
    bench.cfg(rm.HOLDOFF, 0)
    bench.cfg(rm.RED_CTRL, mode if mode is not None else rm.MODE_PRP)
    bench.pace_all(PACINGS[pacing][0])
    bench.wait(400)
    for number in range(ROUNDS):
        builder.round(number)
    bench.sync()
    bench.drain()
    read_counters(bench, builder)
    bench.run(keep_errors=True)
    bench.check_pacing(pacing)
    return builder


def read_counters(bench, builder):
    # Which copy of a twin pair is discarded is free, so DROP_DUP of the two interlinks is
    # checked only as a sum
    builder.model_dup = {}
    bench.action(lambda model: builder.model_dup.update(
        {port: model.counters[port]["DROP_DUP"] for port in INTERLINKS}))
    builder.dup_marks = {}
    for port in INTERLINKS:
        bench.rd(rm.stat_reg(port, "DROP_DUP"), check=False)
        builder.dup_marks[port] = len(bench.apb) - 1
    for port in range(rm.NUM_PORTS):
        for name in rm.PORT_COUNTERS:
            if not (port in INTERLINKS and name == "DROP_DUP"):
                bench.rd(rm.stat_reg(port, name))
    for cls in range(rm.NUM_CLASSES):
        bench.rd(rm.DROP_CLASS + 4 * cls)
    bench.rd(rm.DUP_DISCARD)
    bench.rd(rm.OWN_REMOVED)
    bench.rd(rm.STATUS)
    bench.rd(rm.NODE_SEQ)


def check_drop_dup(bench, builder, pairs=0):
    seen = {port: bench.log.apb[mark].data for port, mark in builder.dup_marks.items()}
    twins = pairs + sum(1 for plan_round in builder.rounds for plan in plan_round.lossless
                        if plan.kind == "twin")
    model = builder.model_dup
    first = INTERLINKS[0]
    if sum(seen.values()) != sum(model.values()) or abs(seen[first] - model[first]) > twins:
        bench.problems.append(f"DROP_DUP on the interlinks {seen}, model {model}, "
                              f"{twins} twin pairs in free order")


def check_rounds(bench, builder, name, eligible=False):
    # With eligible set, a lossless frame to a busy port must also leave ahead of every frame
    # taken in a pick window that opens more than 31 cycles after its last byte in. The bound
    # leaves out frames that wait for own post credits, so only rounds with at most eight
    # edge frames to the interlinks ending together may set it.
    log = bench.log
    out = defaultdict(list)
    for rx in log.rx:
        if not rx.abort:
            out[rx.port].append(rx)
    problems = bench.problems
    worst = {"idle": (-1, None), "busy": (-1, None)}
    after_ahead = -1
    not_eligible = -1
    counts = defaultdict(int)
    largest_group = 0

    # Bank rule valid only if every frame took all its cells
    dropped = {(port, counter): value for port in range(rm.NUM_PORTS)
               for counter, value in bench.model.counters[port].items()
               if counter.startswith("DROP_") and counter != "DROP_DUP" and value}
    if dropped:
        problems.append(f"frames dropped, so the banks are unknown: {dropped}")
    banks = first_cell_banks(bench)

    for plan_round in builder.rounds:
        ends = {}
        for plan in plan_round.lossless:
            records = [log.completed(port, index) for port, index in plan.indices]
            if not records or None in records:
                problems.append(f"round {plan_round.number}: lossless {plan.kind} not taken")
                continue
            ends[id(plan)] = min(record.last for record in records)

            # Lossless by the model's classification, in the mode of its first beat
            for port, index in plan.indices:
                if not bench._lossless(bench.stim.frame(port, index)):
                    problems.append(f"round {plan_round.number}: {plan.kind} from {port} "
                                    f"is not lossless")
                size = len(bench.stim.frame(port, index).data)
                last_bank = (banks[(port, index)] + cells(size) - 1) % 2
                if not dropped and last_bank != plan.bank and plan_round.one_bank is not None:
                    problems.append(f"round {plan_round.number}: last cell of {plan.kind} from "
                                    f"{port} in bank {last_bank}, not {plan.bank}")
        if not ends:
            continue
        base = min(ends[id(plan)] - plan.offset for plan in plan_round.lossless
                   if id(plan) in ends)
        misplaced = [plan.kind for plan in plan_round.lossless
                     if id(plan) in ends and ends[id(plan)] - plan.offset != base]
        if misplaced:
            problems.append(f"round {plan_round.number}: lossless last beats not as planned "
                            f"({misplaced})")
        together = defaultdict(int)
        for value in ends.values():
            together[value] += 1
        largest_group = max(largest_group, max(together.values()))

        for plan in plan_round.lossless:
            if id(plan) not in ends:
                continue
            end = ends[id(plan)]
            for port in plan.dests:
                found = [rx for rx in out[port] if plan.marker in rx.data]
                if len(found) != 1:
                    problems.append(f"round {plan_round.number}: {plan.kind} to port {port} "
                                    f"sent {len(found)} times")
                    continue
                departure = found[0]
                latency = departure.first - end
                ahead = [rx for rx in out[port] if rx is not departure
                         and rx.first < departure.first and rx.last >= end]
                where = (plan_round.number, plan.kind, plan.size, port,
                         len(plan_round.lossless))
                if not ahead:
                    kind = "idle"
                    limit = LATENCY_LIMIT
                else:
                    kind = "busy"
                    limit = BUSY_LINE_LIMIT if port in plan_round.busy else BUSY_FULL_LIMIT
                    started = [rx for rx in ahead if rx.first > end]
                    if len(ahead) > 2 or len(started) > 1:
                        problems.append(Miss("latency", f"round {plan_round.number}: "
                                             f"{plan.kind} to port {port} waited behind "
                                             f"{len(ahead)} frames, {len(started)} started "
                                             f"after its last byte in"))
                    after_ahead = max(after_ahead,
                                      departure.first - max(rx.last for rx in ahead))
                counts[(kind, port in plan_round.idle)] += 1
                if latency > worst[kind][0]:
                    worst[kind] = (latency, where)
                if latency > limit:
                    problems.append(Miss("latency", f"round {plan_round.number}: {plan.kind} "
                                         f"of {plan.size} B to {kind} port {port} in at {end}, "
                                         f"out at {departure.first}: {latency} cycles, limit "
                                         f"{limit}"))
                if not eligible or port not in plan_round.busy:
                    continue
                sent = sorted((rx for rx in out[port] if rx.first < departure.first),
                              key=lambda rx: rx.first)
                for ahead_rx, following in zip(sent, sent[1:]):
                    if pick_window(ahead_rx) > end + ELIGIBLE_LIMIT:
                        not_eligible = max(not_eligible, pick_window(ahead_rx) - end)
                        problems.append(Miss("latency", f"round {plan_round.number}: "
                                             f"{plan.kind} to busy port {port} in at {end}, a "
                                             f"frame taken from cycle {pick_window(ahead_rx)} "
                                             f"left ahead of it at {following.first}, so it "
                                             f"was not eligible {ELIGIBLE_LIMIT} cycles after "
                                             f"its last byte in"))
                        break

    if counts[("idle", True)] == 0:
        problems.append("no lossless frame met an idle port")
    for kind, (latency, where) in worst.items():
        figure(f"target4_{name}_{kind}_max", latency, "cycles")
        figure(f"target4_{name}_{kind}_max_at", where, "(round, kind, size, port, frames)")
    for (kind, planned_idle), count in sorted(counts.items()):
        figure(f"target4_{name}_{kind}_{'idle' if planned_idle else 'busy'}_planned", count,
               "copies")
    figure(f"target4_{name}_busy_after_ahead_max", after_ahead, "cycles")
    if eligible:
        figure(f"target4_{name}_busy_not_eligible_max", not_eligible, "cycles")
    figure(f"target4_{name}_together_max", largest_group, "frames")
    figure(f"target4_{name}_cycles", log.done, "cycles")


# Every scenario at line pacing on each seed, and at mac pacing on the first seed
RANDOM_RUNS = ([pytest.param(scenario, seed, "line", id=f"{scenario}-{seed}")
                for scenario in SCENARIOS for seed in SEEDS]
               + [pytest.param(scenario, SEEDS[0], "mac", id=f"{scenario}-{SEEDS[0]}-mac")
                  for scenario in SCENARIOS])


@pytest.mark.parametrize("scenario,seed,pacing", RANDOM_RUNS)
def test_lossless_latency_random(bench, scenario, seed, pacing):
    builder = run_rounds(bench, scenario, seed, pacing)
    check_rounds(bench, builder, lock_step_name(f"random_{scenario}_{seed}", pacing))
    check_drop_dup(bench, builder)
    bench.finish()




# Directed rounds in lock step. The busy ports drain a backlog of 65-byte frames at the line
# while every sender queues, in one cycle, the best-effort frames of its case and then one
# lossless frame, so that the lossless last beats fall in one cycle.

LOCK_STEP_BACKLOG = 8
LOCK_STEP_BUSY = tuple(range(1, 8))
LOCK_STEP_IDLE = (0, rm.NUM_EDGE, rm.NUM_EDGE + 1)
TWIN = "twin"


def lock_step_round(builder, number, wait, case, bank, busy=LOCK_STEP_BUSY,
                    idle=LOCK_STEP_IDLE, backlog=LOCK_STEP_BACKLOG, size=COLLISION_SIZE):
    """case maps a sender to its best-effort frames as (size, port) and the port of its
    lossless frame of size bytes, TWIN for the two interlinks sending copies of one frame to
    port 0. bank is that of the lossless frames' first cells."""
    bench = builder.bench
    for port in busy:
        bench.stim.ready(port, "off")
    for port in idle:
        bench.stim.ready(port, "on")
    for port in busy:
        feeder = (port + 1) % rm.NUM_PORTS
        for _ in range(backlog):
            data = frames.plain(COLLISION_SIZE, feeder, builder.next_number(), tag=0x9B0)
            builder.send(Sending(feeder, data, 1 << port))

    # One single-cell frame from every sender whose lossless frame would otherwise start in
    # the other bank
    for port, (ahead, _) in case.items():
        first = port + builder.taken[port] + sum(cells(ahead_size) for ahead_size, _ in ahead)
        if first % 2 != bank:
            sink = next(other for other in busy if other != port)
            data = frames.plain(COLLISION_SIZE, port, builder.next_number(), tag=0x9A0)
            builder.send(Sending(port, data, 1 << sink))
    bench.sync()
    bench.wait(200)
    for port in busy:
        bench.stim.ready(port, "line")
    if wait:
        bench.wait(wait)

    # The plans give the bank of the last cell
    last_bank = (bank + cells(size) - 1) % 2
    twin = [port for port, (_, dest) in case.items() if dest == TWIN]
    plans = []
    if twin:
        # A PRP copy is padded to 66 bytes and may end a cycle after the others
        copies, marker = builder.twin_frames(size, builder.mode)
        before = [ahead_size for ahead_size, _ in case[twin[0]][0]]
        offset = (last_beat_cycle(before, len(copies[0]), builder.pacing)
                  - last_beat_cycle(before, size, builder.pacing))
        plans.append(Lossless(marker, twin, [0], len(copies[0]), "twin", last_bank, offset))
    for port in sorted(case):
        ahead, dest = case[port]
        for ahead_size, sink in ahead:
            data = frames.plain(ahead_size, port, builder.next_number(), tag=0x9C0)
            builder.send(Sending(port, data, 1 << sink))
        if dest == TWIN:
            data = copies[twin.index(port)]
            plan = plans[0]
            mask = 1
        else:
            data, marker = builder.lossless_frame(port, size, "goose")
            plan = Lossless(marker, [port], [dest], size, "goose", last_bank)
            plans.append(plan)
            mask = 1 << dest
        plan.indices.append((port, builder.send(Sending(port, data, mask))))
    bench.sync()
    bench.drain(150)
    builder.rounds.append(Round(number, builder.mode, 0, plans, list(idle), list(busy), bank))


def lock_step_run(bench, mode, rounds, pacing="line", **ports):
    # The pacing sets only the ingress MACs
    builder = Builder(bench, random.Random(5), mode, True)
    builder.pacing = pacing
    bench.cfg(rm.HOLDOFF, 0)
    bench.cfg(rm.RED_CTRL, mode)
    bench.pace_all(PACINGS[pacing][0])
    bench.wait(400)
    for number, (wait, case, bank) in enumerate(rounds):
        lock_step_round(builder, number, wait, case, bank, **ports)
    bench.sync()
    bench.drain()
    read_counters(bench, builder)
    bench.run(keep_errors=True)
    bench.check_pacing(pacing)
    return builder


def lock_step_name(name, pacing):
    return name if pacing == "line" else f"{name}_{pacing}"


LOCK_STEP_PACINGS = ["line", "mac"]


# One round after reset with one or two best-effort frames ahead of every lossless frame,
# and the copies of one redundant GOOSE frame among the ten
AHEAD_CASE = {
    0: ([(128, 5), (255, 7)], 1),
    1: ([(407, 3)], 7),
    2: ([(128, 7), (255, 6)], 4),
    3: ([(407, 1)], 9),
    4: ([(256, 2), (127, 2)], 5),
    5: ([(407, 2)], 6),
    6: ([(255, 1), (128, 4)], 8),
    7: ([(407, 5)], 3),
    8: ([(255, 1), (128, 3)], TWIN),
    9: ([(407, 3)], TWIN),
}


@pytest.mark.parametrize("mode", TWIN_MODES)
@pytest.mark.parametrize("pacing", LOCK_STEP_PACINGS)
def test_lossless_after_best_effort(bench, pacing, mode):
    builder = lock_step_run(bench, TWIN_MODES[mode], [(0, AHEAD_CASE, 1)], pacing)
    check_rounds(bench, builder, lock_step_name(f"after_best_effort_{mode}", pacing),
                 eligible=True)
    check_drop_dup(bench, builder)
    bench.finish()


# The same kind of round with one 200-byte best-effort frame ahead on every port, swept over
# one pick period of the busy ports
SWEEP_CASE = {port: ([(200, 2 if port != 2 else 3)], dest)
              for port, dest in {0: 1, 1: 7, 2: 4, 3: 9, 4: 5, 5: 6, 6: 8, 7: 3,
                                 8: TWIN, 9: TWIN}.items()}


@pytest.mark.parametrize("pacing", LOCK_STEP_PACINGS)
def test_lossless_after_best_effort_sweep(bench, pacing):
    rounds = [(wait, SWEEP_CASE, 1) for wait in range(len(COLLISION_OFFSETS))]
    builder = lock_step_run(bench, rm.MODE_HSR, rounds, pacing)
    check_rounds(bench, builder, lock_step_name("after_best_effort_sweep", pacing),
                 eligible=True)
    check_drop_dup(bench, builder)
    bench.finish()


# The one-bank collision of test_targets with both interlinks sending copies of one
# redundant GOOSE frame to idle port 0, and no best-effort frame ahead
def collision_case(source):
    edges = [port for port in range(rm.NUM_EDGE) if port != source]
    busy = list(range(2, rm.NUM_PORTS))
    for shift in range(len(busy)):
        turned = busy[shift:] + busy[:shift]
        if all(port != dest for port, dest in zip(edges, turned)):
            case = {port: ([], dest) for port, dest in zip(edges, turned)}
            return {**case, source: ([], 1), 8: ([], TWIN), 9: ([], TWIN)}
    raise AssertionError(f"no destinations for source {source}")


def pick_collision_twin(bench, pacing, mode, first_bank, size=COLLISION_SIZE):
    rounds = [(COLLISION_START + offset, collision_case(5), (first_bank + number) % 2)
              for number, offset in enumerate(COLLISION_OFFSETS)]
    builder = lock_step_run(bench, TWIN_MODES[mode], rounds, pacing,
                            busy=tuple(range(2, rm.NUM_PORTS)), idle=(0, 1), size=size)
    name = f"pick_collision_twin_{mode}_bank{first_bank}"
    if size != COLLISION_SIZE:
        name += f"_{size}"
    check_rounds(bench, builder, lock_step_name(name, pacing), eligible=True)
    check_drop_dup(bench, builder)
    bench.finish()


TWIN_BANKS = [("prp", 1), ("hsr", 0)]


@pytest.mark.parametrize("mode,first_bank", TWIN_BANKS)
@pytest.mark.parametrize("pacing", LOCK_STEP_PACINGS)
def test_idle_port_pick_collision_twin(bench, pacing, mode, first_bank):
    pick_collision_twin(bench, pacing, mode, first_bank)


# A lossless frame taken by a busy port reads its words as best effort. Eight idle ports
# whose MACs take a beat every cycle read 1,518-byte lossless frames that end around the
# end of the frame in progress on busy port 1, a 1 Gb/s MAC.
STARVE_READERS = ((4, 3), (5, 4), (6, 5), (7, 6), (8, 7), (9, 8), (3, 9), (1, 0))
STARVE_LEADS = range(0, 100, 10)


def test_busy_port_lossless_reads(bench):
    port = 1
    bench.pace_all("line")
    bench.stim.ready(port, "line")
    bench.wait(400)
    rounds = []
    for number, lead in enumerate(STARVE_LEADS):
        ahead = frames.plain(MAX_UNTAGGED, 0, number, tag=0xA00)
        bench.tx(0, ahead, 1 << port)

        # The frame ahead leaves port 1 from about 1,000 to 1,990 cycles after it is queued,
        # and the long frames take 990 cycles to arrive
        bench.wait(1000 - lead)
        for sender, dest in STARVE_READERS:
            data = goose_like(MAX_UNTAGGED, sender, number, 0xA20)
            bench.tx(sender, data, 1 << dest)
        bench.wait(100 + lead)
        index = len(bench.stim.frames[2])
        goose = goose_like(64, 2, number, 0xA10)
        bench.tx(2, goose, 1 << port)
        rounds.append((lead, ahead, index, goose))
        bench.sync()
        bench.drain(150)
    bench.settle()
    bench.run()

    log = bench.log
    out = {rx.data: rx for rx in log.rx if rx.port == port and not rx.abort}
    worst = (-1, None, None)
    for lead, ahead, index, goose in rounds:
        arrival = log.completed(2, index)
        if arrival is None or goose not in out or ahead not in out:
            bench.problems.append(f"lead {lead}: a frame was not delivered")
            continue
        if not out[ahead].first <= arrival.last <= out[ahead].last:
            bench.problems.append(f"lead {lead}: port {port} was not busy when the GOOSE was in")
        latency = out[goose].first - arrival.last
        after = out[goose].first - out[ahead].last
        if latency > worst[0]:
            worst = (latency, lead, after)
        if latency > BUSY_LINE_LIMIT:
            bench.problems.append(Miss("latency", f"lead {lead}: GOOSE in at {arrival.last}, "
                                       f"frame ahead out {out[ahead].first} to "
                                       f"{out[ahead].last}, GOOSE out at {out[goose].first}: "
                                       f"{latency} cycles, limit {BUSY_LINE_LIMIT}"))
    figure("target4_busy_lossless_reads_max", worst[0], "cycles")
    figure("target4_busy_lossless_reads_max_lead", worst[1], "cycles")
    figure("target4_busy_lossless_reads_after_ahead", worst[2], "cycles")
    bench.finish()
