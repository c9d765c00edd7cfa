# Target 4 with MACs at the full AXI rate, up to the latency load of two words a cycle

import random
from bisect import bisect_right
from collections import defaultdict
from dataclasses import dataclass
from fractions import Fraction

import pytest

import frames
import kf_regmap as rm
from conftest import Miss
from test_targets import COLLISION_SIZE, LATENCY_LIMIT, figure, goose_like

WORD_BYTES = 32
BEAT_BYTES = 4
LOAD_WINDOW = 64
LOAD_WORDS = 2 * LOAD_WINDOW
# A beat asks for its share of one word, 1/n for a word of n beats. Shares are counted in
# 1/840 of a word so that every share is whole.
SHARE = 840
TAG = 0xD00
TAG_GOOSE = 0xD80


def beat_shares(size):
    shares = []
    for start in range(0, size, WORD_BYTES):
        beats = -(-min(WORD_BYTES, size - start) // BEAT_BYTES)
        shares += [SHARE // beats] * beats
    return shares


def words(size):
    return -(-size // WORD_BYTES)


def beats(size):
    return -(-size // BEAT_BYTES)


# Offered load, counted from the log

class Ready:
    """o_rx_tready of one port over time, from its logged changes. Low until it first rises."""

    def __init__(self, changes):
        self.cycles = [cycle for cycle, _ in changes]
        self.values = [value for _, value in changes]

    def at(self, cycle):
        position = bisect_right(self.cycles, cycle)
        return position > 0 and self.values[position - 1]

    def low_since(self, cycle):
        """First cycle of the low run that holds cycle."""
        position = bisect_right(self.cycles, cycle)
        return self.cycles[position - 1] if position > 0 else 0


def ingress_beats(bench, problems):
    """Every ingress beat as (earliest, latest, share): the cycle its MAC first offered it.
    Every MAC runs at the full AXI rate, so it offers a beat in every cycle of a frame, and
    the next frame's first beat in the cycle after the last beat of a frame is taken. Only a
    first beat held back at an idle port leaves its offer open, back to the cycle that
    o_rx_tready fell."""
    changes = defaultdict(list)
    for cycle, port, ready in bench.log.rx_ready:
        changes[port].append((cycle, ready))
    found = []
    for port in range(rm.NUM_PORTS):
        ready = Ready(changes[port])
        previous = -1
        records = sorted((record for record in bench.log.txq if record.port == port),
                         key=lambda record: record.first)
        for record in records:
            shares = beat_shares(len(bench.stim.frame(port, record.index).data))
            taken = [cycle for cycle in range(record.first, record.last + 1) if ready.at(cycle)]
            if len(taken) != len(shares) or taken[0] != record.first or taken[-1] != record.last:
                problems.append(f"port {port} frame {record.index}: {len(shares)} beats, "
                                f"{len(taken)} cycles with tready from {record.first} to "
                                f"{record.last}")
                continue
            earliest = record.first
            if record.first - 1 > previous and not ready.at(record.first - 1):
                earliest = max(previous + 1, ready.low_since(record.first - 1))
            found.append((earliest, record.first, shares[0]))
            found += [(cycle + 1, cycle + 1, share) for cycle, share in zip(taken, shares[1:])]
            previous = record.last
    return found


def egress_frames(bench, problems):
    """Every egress frame as (first, last, shares). The abort beat that closes a frame cut by
    reset reads no word and is left out."""
    found = []
    for record in bench.log.rx:
        if record.abort:
            continue
        shares = beat_shares(len(record.data))
        if record.last - record.first + 1 < len(shares):
            problems.append(f"egress port {record.port} frame at {record.first}: "
                            f"{len(shares)} beats in {record.last - record.first + 1} cycles")
            continue
        found.append((record.first, record.last, shares))
    return found


def offered_load(bench, name):
    """Check the words asked of the cell banks over every 64 cycles against the latency
    load. The log gives only the first and last beat of an egress frame. A frame with a gap
    inside counts in each window the largest shares of as many beats as the window holds
    cycles of the frame, so the figure is an upper bound."""
    problems = []
    end = bench.log.done + 1
    starts = [0] * (end + 2)
    windows = [0] * (end + 1)

    # A beat counts in every window that holds a cycle it may fall in
    def add(earliest, latest, share):
        starts[max(0, earliest - LOAD_WINDOW + 1)] += share
        starts[min(latest, end) + 1] -= share

    for earliest, latest, share in ingress_beats(bench, problems):
        add(earliest, latest, share)
    gapped = 0
    for first, last, shares in egress_frames(bench, problems):
        if last - first + 1 == len(shares):
            for beat, share in enumerate(shares):
                add(first + beat, first + beat, share)
            continue
        gapped += 1
        largest = [0]
        for share in sorted(shares, reverse=True):
            largest.append(largest[-1] + share)
        for start in range(max(0, first - LOAD_WINDOW + 1), min(last, end) + 1):
            inside = min(last, start + LOAD_WINDOW - 1) - max(first, start) + 1
            windows[start] += largest[min(inside, len(shares))]

    worst, worst_at, total = 0, 0, 0
    for start in range(end + 1):
        total += starts[start]
        if total + windows[start] > worst:
            worst, worst_at = total + windows[start], start
    load = Fraction(worst, SHARE)
    if load > LOAD_WORDS:
        problems.append(f"{float(load):.3f} words asked in the {LOAD_WINDOW} cycles from "
                        f"{worst_at}, so the stimulus is outside the latency load")
    figure(f"{name}_load_window_max", f"{float(load) / LOAD_WINDOW:.3f}", "words a cycle")
    figure(f"{name}_load_window_at", worst_at, "cycle")
    figure(f"{name}_egress_frames_with_gaps", gapped, "frames")
    bench.problems.extend(problems)


# Lossless frames to idle ports

@dataclass
class Goose:
    source: int
    dest: int
    data: bytes
    round: int
    kind: str
    together: bool = False
    index: int = None


def check_goose(bench, sent, name):
    log = bench.log
    out = defaultdict(list)
    for record in log.rx:
        if not record.abort:
            out[record.port].append(record)
    worst = {}
    least = None
    spread = defaultdict(int)
    ends = defaultdict(list)
    for goose in sent:
        arrival = log.completed(goose.source, goose.index)
        found = [record for record in out[goose.dest] if record.data == goose.data]
        if arrival is not None and not bench._lossless(bench.stim.frame(goose.source, goose.index)):
            bench.problems.append(f"round {goose.round}: GOOSE from {goose.source} is not "
                                  f"lossless")
        if arrival is None or len(found) != 1:
            bench.problems.append(f"round {goose.round}: GOOSE {goose.source}->{goose.dest} "
                                  f"taken {arrival is not None}, sent {len(found)} times")
            continue
        departure = found[0]
        ends[(goose.round, goose.together)].append(arrival.last)
        ahead = [record for record in out[goose.dest] if record is not departure
                 and record.first < departure.first and record.last >= arrival.last]
        if ahead:
            bench.problems.append(f"round {goose.round}: port {goose.dest} was not idle")
            continue
        latency = departure.first - arrival.last
        least = latency if least is None else min(least, latency)
        if latency > worst.get(goose.kind, (-1,))[0]:
            worst[goose.kind] = (latency, (goose.round, goose.source, goose.dest))
        if latency > LATENCY_LIMIT:
            bench.problems.append(Miss("latency", f"round {goose.round}: {goose.kind} GOOSE "
                                       f"{goose.source}->{goose.dest} in at {arrival.last}, "
                                       f"out at {departure.first}: {latency} cycles, limit "
                                       f"{LATENCY_LIMIT}"))
    for (_, together), cycles in ends.items():
        if together and len(cycles) > 1:
            spread[max(cycles) - min(cycles)] += 1
    for kind, (latency, where) in sorted(worst.items()):
        figure(f"{name}_{kind}_latency_max", latency, "cycles")
        figure(f"{name}_{kind}_latency_max_at", where, "(round, source, port)")
    figure(f"{name}_latency_min", least, "cycles")
    figure(f"{name}_goose_checked", len(sent), "frames")
    if spread:
        figure(f"{name}_together_spread", dict(sorted(spread.items())), "cycles: rounds")


def goose_frame(source, dest, number, round_number, kind):
    return Goose(source, dest, goose_like(COLLISION_SIZE, source, number, TAG_GOOSE),
                 round_number, kind)


# Seven ports at the full rate both ways, GOOSE frames to the other three

BACKGROUND_PORTS = 7
BACKGROUND_ROUNDS = 80
# Largest untagged frame of whole words
LARGEST_WHOLE = beats(1504)
ROUND_SLOTS = range(220, 361)
FIRST_END = 100
STAGGER = range(-24, 25)
# Words that a GOOSE frame adds to a window beyond the seven full-rate streams: in and out
# from a port that sends nothing else, out and what its beats ask above the stream's share
# from a busy port
GOOSE_WORDS = words(COLLISION_SIZE)
GOOSE_LAST = beats(COLLISION_SIZE) - 1
EXTRA_IDLE = 2 * GOOSE_WORDS
EXTRA_BUSY = 2 * GOOSE_WORDS - Fraction(beats(COLLISION_SIZE), WORD_BYTES // BEAT_BYTES)
EXTRA_ROOM = LOAD_WORDS - 2 * BACKGROUND_PORTS * Fraction(LOAD_WINDOW, WORD_BYTES // BEAT_BYTES)


def whole_words(rng, slots):
    """Frame sizes of whole words, 64 to 1,504 bytes, that fill slots beats at the full rate
    up to 15 short, so a stream asks for exactly one word in eight cycles."""
    sizes = []
    while slots > LARGEST_WHOLE:
        size = rng.randrange(32, min(LARGEST_WHOLE, slots - 16) + 1, 8)
        sizes.append(size)
        slots -= size
    if slots // 8 >= 2:
        sizes.append(slots // 8 * 8)
    return [BEAT_BYTES * size for size in sizes]


def start_full_rate(bench):
    # No hold-off, every MAC at the full AXI rate both ways
    bench.cfg(rm.HOLDOFF, 0)
    bench.pace_all("full")
    for port in range(rm.NUM_PORTS):
        bench.stim.ready(port, "on")
    bench.wait(400)


def background_rounds(bench, seed):
    # Each round's streams are queued in one cycle once every frame of the last round is in,
    # so a beat that the block held back in an earlier round moves no planned slot.
    rng = random.Random(0xD000 + seed)
    ports = list(range(rm.NUM_PORTS))
    busy = sorted(rng.sample(ports, BACKGROUND_PORTS))
    idle = [port for port in ports if port not in busy]
    sink = dict(zip(busy, busy[1:] + busy[:1]))
    start_full_rate(bench)

    sent = []
    number = 0
    for round_number in range(BACKGROUND_ROUNDS):
        length = rng.choice(ROUND_SLOTS)
        end = rng.randint(FIRST_END, length - 40)
        dests = rng.sample(idle, rng.choice((1, 2, 3, 3, 3)))
        together = rng.random() < 0.5

        # Sources, idle ports while the load leaves room for them
        room = EXTRA_ROOM
        plans = []
        for dest in dests:
            free_idle = [port for port in idle if port != dest
                         and port not in (plan[0] for plan in plans)]
            free_busy = [port for port in busy if port not in (plan[0] for plan in plans)]
            later = len(dests) - len(plans) - 1
            if free_idle and room >= EXTRA_IDLE + later * EXTRA_BUSY and rng.random() < 0.6:
                source = rng.choice(free_idle)
                room -= EXTRA_IDLE
            else:
                source = rng.choice(free_busy)
                room -= EXTRA_BUSY
            plans.append((source, dest, 0 if together else rng.choice(STAGGER)))
        assert room >= 0

        # Busy senders first, so the idle ones can end with them
        queues = {port: [] for port in busy}
        ends = []
        timed = []
        for source, dest, offset in sorted(plans, key=lambda plan: plan[0] in idle):
            number += 1
            goose = goose_frame(source, dest, number, round_number,
                                "stream" if source in busy else "alone")
            goose.together = together
            sent.append(goose)
            if source in idle:
                last = ends[0] if together and ends else end + offset
                timed.append((last - GOOSE_LAST, goose))
                continue
            sizes = whole_words(rng, end + offset - GOOSE_LAST)
            queues[source] += [(size, None) for size in sizes]
            queues[source].append((len(goose.data), goose))
            ends.append(sum(beats(size) for size in sizes) + GOOSE_LAST)
        for port in busy:
            taken = sum(beats(size) for size, _ in queues[port])
            queues[port] += [(size, None) for size in whole_words(rng, length - taken)]

        bench.sync()
        for port in busy:
            for size, goose in queues[port]:
                index = len(bench.stim.frames[port])
                if goose is None:
                    number += 1
                    bench.tx(port, frames.plain(size, port, number, tag=TAG), 1 << sink[port])
                else:
                    goose.index = index
                    bench.tx(port, goose.data, 1 << goose.dest)
        now = 0
        for start, goose in sorted(timed, key=lambda item: item[0]):
            bench.wait(start - now)
            now = start
            goose.index = len(bench.stim.frames[goose.source])
            bench.tx(goose.source, goose.data, 1 << goose.dest)
    bench.settle()
    bench.run(keep_errors=True)
    return sent


@pytest.mark.parametrize("seed", range(1, 5))
def test_full_rate_background(bench, seed):
    sent = background_rounds(bench, seed)
    name = f"load_background_{seed}"
    check_goose(bench, sent, name)
    offered_load(bench, name)
    bench.finish()


# Short bursts on all ten ports, GOOSE frames during them or right after

BURST_SIZES = range(64, 257, WORD_BYTES)
BURST_ROUNDS = 80
# Words of a round's frames. With short bursts a round asks for no more than one window's
# words in and out, and it starts only after a window without traffic, so no window can ask
# for more. Longer bursts put a round's words in and out in the same cycles, and only the
# count from the log keeps them within the load.
BURST_WORDS = {"short": LOAD_WORDS // 2, "edge": 240}
QUIET = LOAD_WINDOW + 6
LATE = range(0, 48)


def burst_rounds(bench, seed, round_words):
    rng = random.Random(0xD100 + seed)
    ports = list(range(rm.NUM_PORTS))
    start_full_rate(bench)
    sent = []
    number = 0
    for round_number in range(BURST_ROUNDS):
        idle = rng.sample(ports, rng.randint(1, 3))
        sinks = [port for port in ports if port not in idle]
        plans = []
        for dest in idle:
            source = rng.choice([port for port in ports if port != dest])
            plans.append((source, dest, rng.choice(("during", "end", "after"))))

        # One frame on every port, then more while the round's words allow
        budget = round_words - GOOSE_WORDS * len(plans)
        bursts = {port: [] for port in ports}
        order = ports[:]
        rng.shuffle(order)
        for port in order:
            size = BURST_SIZES[0]
            bursts[port].append(size)
            budget -= words(size)
        while True:
            port = rng.choice(ports)
            size = rng.choice(BURST_SIZES)
            if words(size) > budget:
                break
            bursts[port].append(size)
            budget -= words(size)

        queues = {port: [] for port in ports}
        for port in ports:
            for size in bursts[port]:
                number += 1
                data = frames.plain(size, port, number, tag=TAG)
                dest = rng.choice([sink for sink in sinks if sink != port])
                queues[port].append((data, 1 << dest, None))
        delayed = []
        for source, dest, kind in plans:
            number += 1
            goose = goose_frame(source, dest, number, round_number, kind)
            sent.append(goose)
            if kind == "during":
                queues[source].insert(rng.randrange(len(queues[source])),
                                      (goose.data, 1 << dest, goose))
            elif kind == "end":
                queues[source].append((goose.data, 1 << dest, goose))
            else:
                delayed.append((rng.choice(LATE), goose))
        for port in ports:
            for data, mask, goose in queues[port]:
                if goose is not None:
                    goose.index = len(bench.stim.frames[port])
                bench.tx(port, data, mask)
        now = 0
        for delay, goose in sorted(delayed, key=lambda item: item[0]):
            if delay > now:
                bench.wait(delay - now)
                now = delay
            goose.index = len(bench.stim.frames[goose.source])
            bench.tx(goose.source, goose.data, 1 << goose.dest)
        bench.sync()
        bench.drain(QUIET)
    bench.settle()
    bench.run(keep_errors=True)
    return sent


@pytest.mark.parametrize("length,seed", [("short", seed) for seed in range(1, 4)]
                         + [("edge", seed) for seed in range(1, 7)])
def test_full_rate_bursts(bench, length, seed):
    sent = burst_rounds(bench, seed, BURST_WORDS[length])
    name = f"load_bursts_{length}_{seed}"
    check_goose(bench, sent, name)
    offered_load(bench, name)
    bench.finish()
