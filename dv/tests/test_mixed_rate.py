# Egress MACs at 1 Gb/s beside MACs at the full AXI rate: no gap inside a frame, and target 4

import random
from collections import Counter, defaultdict

import pytest

import frames
import kf_regmap as rm
import kftm_sim as sim
from conftest import PACINGS
from test_latency_random import (BEST_EFFORT_PRIOS, MAX_UNTAGGED, WIRE_OVERHEAD, Builder, Lossless, Round, Sending,
                                 check_drop_dup, check_rounds, last_beat_cycle, read_counters)
from test_targets import CTRL, NEVER, figure, goose_like

# Line pacing of the testbench's 1 Gb/s MAC, in 1/25 cycle units
BYTE_SUBCYCLES = 16
SUBCYCLES = 25
BEAT_BYTES = 4
ROUNDS = 14
LOSSLESS_CLASSES = (5, 6)
BEST_EFFORT_MASK = sum(1 << prio for prio in BEST_EFFORT_PRIOS)
TAG_HELD = 0x9D0
TAG_READER = 0x9E0

# Number of 1 Gb/s egress ports (None: three to five), seed, redundancy mode
RUNS = {
    "one-line-off-1": (1, 1, rm.MODE_OFF),
    "one-line-hsr-2": (1, 2, rm.MODE_HSR),
    "mixed-prp-3": (None, 3, rm.MODE_PRP),
    "mixed-off-4": (None, 4, rm.MODE_OFF),
}


def line_walk(log, ports):
    """Frames on 1 Gb/s egress ports whose last beat comes later than the MAC's own walk,
    which takes every beat in the cycle the line is free. After a late frame the start of the
    next one is known only to a cycle, so the walk checks its bound until a first beat that
    waited for tvalid makes it exact again. Returns frames checked, late and early ones."""
    checked = 0
    late = []
    early = []
    for port in ports:
        line_next = 0
        exact = True
        for rx in sorted((rx for rx in log.rx if rx.port == port), key=lambda rx: rx.first):
            if rx.abort:
                line_next = rx.last * SUBCYCLES + (BEAT_BYTES + WIRE_OVERHEAD) * BYTE_SUBCYCLES
                exact = False
                continue
            if line_next <= (rx.first - 1) * SUBCYCLES:
                start = rx.first * SUBCYCLES
                exact = True
            else:
                start = min(line_next, rx.first * SUBCYCLES)
            beats = -(-len(rx.data) // BEAT_BYTES)
            last_bytes = len(rx.data) - BEAT_BYTES * (beats - 1)
            last_start = start + BEAT_BYTES * BYTE_SUBCYCLES * (beats - 1)
            expected = -(-last_start // SUBCYCLES)
            checked += 1
            if rx.last > expected:
                late.append((port, rx.first, rx.last - expected, len(rx.data)))
                last_start = rx.last * SUBCYCLES
                exact = False
            elif rx.last < expected and exact:
                early.append((port, rx.first, expected - rx.last, len(rx.data)))
                last_start = rx.last * SUBCYCLES
                exact = False
            line_next = last_start + (last_bytes + WIRE_OVERHEAD) * BYTE_SUBCYCLES
    return checked, late, early


def assign_senders(plans, rng, senders):
    """A sender for every plan, never one of its destinations, each sender used once."""
    for _ in range(200):
        order = rng.sample(senders, len(senders))
        if all(sender not in plan.dests for sender, plan in zip(order, plans)):
            return order[:len(plans)]
    order = []
    free = list(senders)
    for plan in plans:
        choices = [port for port in free if port not in plan.dests]
        if not choices:
            return None
        order.append(rng.choice(choices))
        free.remove(order[-1])
    return order


class MixedBuilder(Builder):
    """Rounds of lossless frames that end together on idle full-rate ports and busy 1 Gb/s
    ports, with pause rising and falling on best-effort priorities of the busy ports while
    they are in mid-frame."""

    def __init__(self, bench, rng, mode, line_ports):
        super().__init__(bench, rng, mode, False)
        self.line_ports = line_ports
        self.full_ports = [port for port in range(rm.NUM_PORTS) if port not in line_ports]
        self.pause_masks = {}
        self.falls = []
        self.rises = []

    def set_pause(self, port, mask):
        mark = self.bench.pause(port, mask)
        self.pause_masks[port] = mask
        return mark

    def release_all(self):
        for port, mask in sorted(self.pause_masks.items()):
            if mask:
                self.set_pause(port, 0)

    def mixed_round(self, number):
        bench = self.bench
        rng = self.rng
        mode = self.mode
        busy = [port for port in self.line_ports if number == 0 or rng.random() < 0.8]
        busy = busy or [rng.choice(self.line_ports)]
        idle = [port for port in range(rm.NUM_PORTS) if port not in busy]
        band = "large" if number == 0 else rng.choice(("short", "small", "mixed", "mixed",
                                                         "large", "large"))

        # Lossless plans: one frame for every idle port, some of them multicast GOOSE, and one
        # for each busy port, ten in all when the groups are single
        order = rng.sample(idle, len(idle))
        plans = []
        while order:
            width = 1 if number == 0 or rng.random() < 0.75 else rng.randint(2, 4)
            group = sorted(order[:width])
            order = order[width:]
            kind = "goose" if width > 1 else rng.choice(("goose", "goose", "sv", "pcp"))
            plans.append(Lossless(b"", [], group, 0, kind))
        for port in busy:
            plans.append(Lossless(b"", [], [port], 0, "goose"))
        senders = assign_senders(plans, rng, list(range(rm.NUM_PORTS)))
        assert senders is not None, f"round {number}: no sender assignment"
        for plan, sender in zip(plans, senders):
            plan.senders = [sender]
            least = 64 if plan.kind == "pcp" else 60
            plan.size = self.size_of(band, least)
            if plan.kind == "pcp" and rng.random() < 0.5:
                plan.size = min(plan.size + 4, MAX_UNTAGGED + 4)
        jitter = number != 0 and rng.random() < 0.2
        for plan in plans:
            plan.offset = rng.randint(-3, 3) if jitter else 0
        least_fill = 2 * 129 + 2 * WIRE_OVERHEAD
        slot = max(last_beat_cycle([least_fill - WIRE_OVERHEAD], plan.size, self.pacing)
                   - plan.offset for plan in plans)
        target = slot + 4 + rng.randint(0, 60)

        fall, rise = self.backlog(busy, target, with_pause=True)

        # Round traffic in one cycle: fillers, the lossless frame ending at the target, and
        # best-effort frames after it on every port
        sequences = defaultdict(list)
        for plan in plans:
            sender = plan.senders[0]
            data, plan.marker = self.lossless_frame(sender, plan.size, plan.kind)
            mask = sum(1 << port for port in plan.dests)
            self.plan_port(sequences, sender, target + plan.offset, data, mask, None, mode,
                           idle, busy, plan.marker)
        # A port that sends no lossless frame would finish its first frame well before the
        # target, so it sends only to busy ports, where no idle reader meets it
        for port in range(rm.NUM_PORTS):
            sinks = [dest for dest in range(rm.NUM_PORTS) if dest != port]
            if port not in senders:
                sinks = [dest for dest in busy if dest != port]
            for _ in range(rng.choice((0, 1, 1, 2)) if sinks else 0):
                dest = 1 << rng.choice(sinks)
                if rng.random() < 0.3:
                    dest |= 1 << rng.choice(sinks)
                data = self.best_effort(port, self.size_of(band), mode)
                sequences[port].append(Sending(port, data, dest))
        for port in range(rm.NUM_PORTS):
            for sending in sequences[port]:
                index = self.send(sending)
                if sending.lossless:
                    plan = next(plan for plan in plans if plan.marker == sending.marker)
                    plan.indices.append((port, index))

        # Pause falling, then rising, while a busy port is in mid-frame
        if fall is not None:
            self.bench.stim.rxbeat(fall, rng.randint(2, 8))
            self.falls.append((number, fall, self.set_pause(fall, 0)))
        if rise is not None:
            self.bench.stim.rxbeat(rise, rng.randint(2, 8))
            mask = self.pause_masks.get(rise, 0) | BEST_EFFORT_MASK
            self.rises.append((number, rise, self.set_pause(rise, mask)))

        self.emit_writes(target, busy)
        bench.sync()
        self.release_all()
        bench.drain(150)
        self.rounds.append(Round(number, mode, target, plans, idle, list(self.line_ports)))

    def backlog(self, busy, target, with_pause):
        """Best-effort backlog of the busy 1 Gb/s ports, held until it is in, with some
        best-effort priorities paused. Returns the busy ports whose pause falls and rises in
        mid-frame."""
        bench = self.bench
        rng = self.rng
        for port in busy:
            bench.stim.ready(port, "off")

        # Paused priorities, some on idle ports with frames held behind them
        if with_pause:
            for port in range(rm.NUM_PORTS):
                if rng.random() < 0.35:
                    prios = rng.sample(BEST_EFFORT_PRIOS, rng.randint(1, 3))
                    self.set_pause(port, sum(1 << prio for prio in prios))
        fall = rng.choice(busy) if with_pause else None
        rise = None
        if with_pause and len(busy) > 1:
            rise = rng.choice([port for port in busy if port != fall])
        if fall is not None and not self.pause_masks.get(fall):
            self.set_pause(fall, 1 << rng.choice(BEST_EFFORT_PRIOS))

        feeders = rng.sample(range(rm.NUM_PORTS), rm.NUM_PORTS)
        turn = 0
        need = (target + 150) * SUBCYCLES // BYTE_SUBCYCLES
        for port in busy:
            queued = 0
            while queued < need:
                feeder = feeders[turn % len(feeders)]
                turn += 1
                if feeder == port:
                    continue
                dest = 1 << port
                if rng.random() < 0.25:
                    dest |= 1 << rng.choice([other for other in range(rm.NUM_PORTS)
                                             if other not in (port, feeder)])
                data = self.best_effort(feeder, rng.randint(60, MAX_UNTAGGED), self.mode)
                self.send(Sending(feeder, data, dest))
                if not self.pause_masks.get(port, 0) & self.prio_of(data):
                    queued += len(data) + WIRE_OVERHEAD
        for port, mask in self.pause_masks.items():
            if not mask:
                continue
            prio = rng.choice([prio for prio in BEST_EFFORT_PRIOS if mask >> prio & 1])
            for _ in range(rng.randint(1, 2)):
                feeder = rng.choice([other for other in range(rm.NUM_PORTS) if other != port])
                data = frames.plain(rng.randint(64, 600), feeder, self.next_number(),
                                    tag=TAG_HELD, vlan=(prio, rng.randint(1, 4094)))
                self.send(Sending(feeder, data, 1 << port))
        bench.sync()
        bench.wait(30)
        for port in busy:
            bench.stim.ready(port, "line")
        return fall, rise


def setup(bench, rng, mode, line_count, edits=True, pacing="line"):
    # The pacing sets only the ingress MACs
    count = line_count or rng.randint(3, 5)
    line_ports = sorted(rng.sample(range(rm.NUM_PORTS), count))
    builder = MixedBuilder(bench, rng, mode, line_ports)
    builder.pacing = pacing
    bench.cfg(rm.HOLDOFF, 0)
    bench.cfg(rm.RED_CTRL, mode)
    if edits:
        for port in rng.sample(range(rm.NUM_PORTS), 4):
            vlan = rng.choice((rm.VLAN_TAG, rm.VLAN_STRIP, rm.VLAN_KEEP))
            remark = rm.PCP_REMARK if rng.random() < 0.5 else 0
            bench.port_cfg(port, rm.PORT_CTRL, CTRL | vlan << rm.VLAN_SHIFT | remark)
    bench.pace_all(PACINGS[pacing][0])
    for port in range(rm.NUM_PORTS):
        bench.stim.ready(port, "line" if port in line_ports else "on")
    bench.wait(400)
    return builder


def underrun_errors(log):
    return [error for error in log.errors if "underrun" in error]


def continuity_checks(bench, builder, name):
    """The MAC walk on every 1 Gb/s port, and the pause changes that had to land in
    mid-frame."""
    log = bench.log
    checked, late, early = line_walk(log, builder.line_ports)
    if checked < 10 * len(builder.rounds):
        bench.problems.append(f"only {checked} frames on the 1 Gb/s ports")
    for port, first, cycles, size in late:
        bench.problems.append(f"port {port}: {size} B frame from cycle {first} ended {cycles} "
                              f"cycles after its line time")
    for port, first, cycles, size in early:
        bench.problems.append(f"port {port}: {size} B frame from cycle {first} ended {cycles} "
                              f"cycles before its line time, the walk drifted")

    # Each pause change is placed against the port's beats, so it must fall inside a frame
    inside = {}
    for kind, changes in (("fall", builder.falls), ("rise", builder.rises)):
        inside[kind] = 0
        for number, port, mark in changes:
            command = log.apb[mark].cycle
            change = next((cycle for cycle, which, _ in log.pause_state
                           if which == port and cycle > command), None)
            during = change is not None and any(
                rx.port == port and rx.first < change <= rx.last for rx in log.rx)
            inside[kind] += during
        figure(f"continuity_{name}_pause_{kind}_in_frame", f"{inside[kind]}/{len(changes)}",
               "changes")
    if builder.falls and inside["fall"] == 0:
        bench.problems.append("no pause fell while a 1 Gb/s port was in mid-frame")
    if builder.rises and inside["rise"] == 0:
        bench.problems.append("no pause rose while a 1 Gb/s port was in mid-frame")

    # The lossless frames of every round ended together, ten in the first
    ends = Counter()
    for plan_round in builder.rounds:
        for plan in plan_round.lossless:
            for port, index in plan.indices:
                record = log.completed(port, index)
                if record is not None:
                    ends[(plan_round.number, record.last)] += 1
    together = max(ends.values(), default=0)
    if together < rm.NUM_PORTS:
        bench.problems.append(f"at most {together} lossless frames ended in one cycle")

    underruns = underrun_errors(log)
    figure(f"continuity_{name}_line_ports", builder.line_ports, "ports")
    figure(f"continuity_{name}_line_frames", checked, "frames")
    figure(f"continuity_{name}_late_frames", len(late), "frames")
    figure(f"continuity_{name}_late_max", max((cycles for _, _, cycles, _ in late), default=0),
           "cycles")
    figure(f"continuity_{name}_underruns", len(underruns), "gaps")
    figure(f"continuity_{name}_together_max", together, "frames")


# Every run at line ingress pacing, and one at mac pacing
MIXED_RUNS = ([pytest.param(run, "line", id=run) for run in RUNS]
              + [pytest.param("one-line-hsr-2", "mac", id="one-line-hsr-2-mac")])


@pytest.mark.parametrize("run,pacing", MIXED_RUNS)
def test_mixed_rate_random(bench, run, pacing):
    """Rounds of lossless frames ending together, toward idle ports whose MACs take a beat
    every cycle and toward busy ports whose MACs take beats at 1 Gb/s. The first round of a
    one-line run has nine 1,000- to 1,518-byte readers at the full rate against one busy
    1 Gb/s port."""
    line_count, seed, mode = RUNS[run]
    rng = random.Random(0x5D00 + seed)
    builder = setup(bench, rng, mode, line_count, pacing=pacing)
    for number in range(ROUNDS):
        builder.mixed_round(number)
    bench.sync()
    bench.drain()
    read_counters(bench, builder)
    bench.run(keep_errors=True)
    bench.check_pacing(pacing)

    name = run if pacing == "line" else f"{run}_{pacing}"
    check_rounds(bench, builder, f"mixed_{name}")
    check_drop_dup(bench, builder)
    continuity_checks(bench, builder, name)
    bench.finish()


def test_mixed_rate_reset(bench):
    """A reset while a 1 Gb/s port is in mid-frame, with lossless frames being read at the
    full rate. A round before the reset and one after it are checked whole, and the frames
    sent before the reset must be ones the model sent."""
    rng = random.Random(0x5D50)
    builder = setup(bench, rng, rm.MODE_OFF, 3, edits=False)
    builder.mixed_round(0)

    # Load of the next round, cut by the reset on a busy 1 Gb/s port in mid-frame
    victim = builder.line_ports[0]
    builder.backlog(builder.line_ports, 2500, with_pause=False)
    for number, port in enumerate(builder.full_ports):
        sender = (port + 1) % rm.NUM_PORTS
        data = goose_like(MAX_UNTAGGED, sender, number, TAG_READER)
        builder.send(Sending(sender, data, 1 << port))
    for port in rng.sample(range(rm.NUM_PORTS), 3):
        sink = rng.choice([other for other in builder.line_ports if other != port])
        builder.send(Sending(port, builder.best_effort(port, MAX_UNTAGGED, rm.MODE_OFF),
                             1 << sink))

    # The long GOOSE frames are in after about 990 cycles and take 380 to read, and the
    # frames behind them are still arriving
    bench.wait(1150)
    bench.stim.rxbeat(victim, rng.randint(5, 14))
    before = {}
    bench.stim.reset(10)
    bench.apb.append(("act", lambda model: (before.update(model.expected_records()),
                                            model.reset()), None, None))
    bench.cfg(rm.HOLDOFF, 0)
    bench.sync()
    bench.drain(300)
    builder.mixed_round(1)
    bench.sync()
    bench.drain()
    read_counters(bench, builder)
    bench.stim.end()
    bench.log = sim.run(bench.stim, bench.name, seed=bench.seed, clean=False)
    bench.problems.extend(sim.port_rule_problems(bench.log))

    log = bench.log
    reset = log.resets[1]
    cut = bench.replay_after_reset(reset)
    bench.problems.extend(sim.check_aborts(log))
    bench.problems.extend(sim.compare_egress(bench.model, log, (reset.last, NEVER)))

    # Frames that left before the reset, each one the model sent on that port
    for port in range(rm.NUM_PORTS):
        want = Counter(record.data for record in before.get(port, []))
        got = Counter(rx.data for rx in log.rx
                      if rx.port == port and not rx.abort and rx.last < reset.first)
        extra = got - want
        if extra:
            bench.problems.append(f"port {port}: {sum(extra.values())} frames before the reset "
                                  f"that the model did not send")
    in_frame = [rx for rx in log.rx if rx.port == victim and rx.abort
                and rx.first < reset.first <= rx.last]
    if len(in_frame) != 1:
        bench.problems.append(f"port {victim} was not in mid-frame at the reset")

    check_rounds(bench, builder, "mixed_reset")
    continuity_checks(bench, builder, "reset")
    figure("continuity_reset_cut_ingress", len(cut), "frames")
    bench.check()
