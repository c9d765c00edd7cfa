# Deficit round robin at the smallest quantum: line rate, and writes below it refused

import random
from collections import defaultdict

import pytest

import frames
import kf_regmap as rm
from test_targets import (CYCLE_NS, NEVER, WIRE_OVERHEAD, figure, ingress_rates,
                          line_rate_checks, rate_problems)

BEST_EFFORT_PCP = (0, 1, 2, 3, 4, 7)
QUANTUM_REGISTERS = (rm.QUANTUM01, rm.QUANTUM23, rm.QUANTUM45, rm.QUANTUM67)
# Maximum and minimum frames mixed, or maximum frames only, which need the most turns of
# the round robin for each pick
SIZES = {"mixed": (64, 1518), "maximum": (1518,)}
# Egress MACs stay stopped this long at the start of each segment, so every egress port
# starts with a backlog of several classes that the line-rate arrivals keep up
HOLD_CYCLES = 2000
SEGMENT_FRAMES = 48


def egress_rate(log, port, after, before):
    """Frames a port sent between two cycles, and their rate in Gb/s from the first frame's
    start to the last frame's start, counting preamble, FCS and gap as the MAC does."""
    sent = [rx for rx in log.rx
            if rx.port == port and not rx.abort and after < rx.first < before]
    if len(sent) < 2:
        return None, sent
    bits = sum(8 * (len(rx.data) + WIRE_OVERHEAD) for rx in sent[:-1])
    return bits / ((sent[-1].first - sent[0].first) * CYCLE_NS), sent


def class_turns(sent):
    """Picks whose class differs from the pick before, by the PCP of the tag."""
    classes = [rx.data[14] >> 5 for rx in sent]
    return sum(1 for before, after in zip(classes, classes[1:]) if before != after)


@pytest.mark.parametrize("sizes, order, seed", [("mixed", "step", 1), ("mixed", "step", 2),
                                                 ("mixed", "free", 1), ("maximum", "step", 3)])
def test_line_rate_at_minimum_quantum(bench, sizes, order, seed):
    """Every port at line rate in both directions, all eight quanta of every port at the
    minimum. Each segment maps sources onto destinations one to one, so no egress port is
    oversubscribed, and each source spreads its frames over the six best-effort classes.
    In step, every source sends the same sizes and classes in the same order, so the egress
    ports take in the same cycles. Free, each source draws its own. The egress MACs start
    late, so the round robin turns over backlogged queues for the whole segment and must
    keep the line busy."""
    rng = random.Random(3100 + seed)
    bench.cfg(rm.HOLDOFF, 0)
    for port in range(rm.NUM_PORTS):
        for offset in QUANTUM_REGISTERS:
            bench.port_cfg(port, offset, rm.QUANTUM_MIN | rm.QUANTUM_MIN << 16)
    for offset in QUANTUM_REGISTERS:
        bench.rd(rm.port_reg(rng.randrange(rm.NUM_PORTS), offset))
    bench.wait(400)

    shifts = rng.sample(range(1, rm.NUM_PORTS), 3)
    segments = []
    count = 0
    for number, shift in enumerate(shifts):
        for port in range(rm.NUM_PORTS):
            bench.stim.ready(port, "off")
        first_index = number * SEGMENT_FRAMES
        for index in range(first_index, first_index + SEGMENT_FRAMES):
            size = rng.choice(SIZES[sizes])
            pcp = rng.choice(BEST_EFFORT_PCP)
            for port in range(rm.NUM_PORTS):
                if order == "free":
                    size = rng.choice(SIZES[sizes])
                    pcp = rng.choice(BEST_EFFORT_PCP)
                vlan = (pcp, rng.randrange(1, 4095))
                data = frames.plain(size, port, index, tag=0x3100 + seed, vlan=vlan)
                bench.tx(port, data, 1 << (port + shift) % rm.NUM_PORTS)
                count += 1
        bench.wait(HOLD_CYCLES)
        bench.rd(rm.ID)
        mark = len(bench.apb) - 1
        for port in range(rm.NUM_PORTS):
            bench.stim.ready(port, "line")
        bench.sync()
        bench.drain(300)
        segments.append((range(first_index, first_index + SEGMENT_FRAMES), mark))
    bench.settle()
    bench.run()

    log = bench.log
    problems, delivered = line_rate_checks(bench, count)
    low, high = ingress_rates(bench.stim, log, [(port, indices) for indices, _ in segments
                                                for port in range(rm.NUM_PORTS)])
    problems += rate_problems(low, high)

    # Egress at line rate from the release of the MACs to the end of each segment
    egress_low, egress_high = 2.0, 0.0
    turns = defaultdict(int)
    for number, (indices, mark) in enumerate(segments):
        release = log.apb[mark].cycle
        end = log.apb[segments[number + 1][1]].cycle if number + 1 < len(segments) else NEVER
        for port in range(rm.NUM_PORTS):
            rate, sent = egress_rate(log, port, release, end)
            if len(sent) != len(indices) or rate is None:
                problems.append(f"segment {number}: port {port} sent {len(sent)} of "
                                f"{len(indices)} frames after the release at {release}")
                continue
            egress_low, egress_high = min(egress_low, rate), max(egress_high, rate)
            if not 0.999 <= rate <= 1.001:
                problems.append(f"segment {number}: port {port} sent at {rate:.4f} Gb/s from "
                                f"{sent[0].first} to {sent[-1].first}")
            turns[port] += class_turns(sent)
    least = min(turns.values(), default=0)
    if least < len(segments) * SEGMENT_FRAMES // 4:
        problems.append(f"the round robin changed class only {dict(turns)} times per port")

    figure(f"quantum_min_line_rate_{sizes}_{order}{seed}_frames", delivered, "frames")
    figure(f"quantum_min_line_rate_{sizes}_{order}{seed}_ingress_rate_min", f"{low:.4f}", "Gb/s")
    figure(f"quantum_min_line_rate_{sizes}_{order}{seed}_egress_rate_min", f"{egress_low:.4f}", "Gb/s")
    figure(f"quantum_min_line_rate_{sizes}_{order}{seed}_egress_rate_max", f"{egress_high:.4f}", "Gb/s")
    figure(f"quantum_min_line_rate_{sizes}_{order}{seed}_class_turns_min", least, "picks")
    figure(f"quantum_min_line_rate_{sizes}_{order}{seed}_stall_max", max(log.stall.values(), default=-1),
           "cycles")
    bench.problems.extend(problems)
    bench.finish()


def quantum_writes():
    """(register value, strobes) of each write, from the reset value of both fields."""
    low, legal = rm.QUANTUM_MIN - 1, rm.QUANTUM_MIN
    return [
        (low | 1536 << 16, 0xF),
        (1536 | low << 16, 0xF),
        (0 | 1536 << 16, 0xF),
        (1536 | 0 << 16, 0xF),
        (low | low << 16, 0xF),
        (legal | (legal + 444) << 16, 0xF),
        ((legal + 544) | legal << 16, 0xF),
        (legal | legal << 16, 0xF),
        (0xFFFF | 0xFFFF << 16, 0xF),
        # one byte lane, the other byte of the field kept
        (0x00FF, 0x1),
        (0x0000, 0x2),
        ((legal >> 8) << 24, 0x8),
        (0x0000, 0xC),
        (0x0600_0600, 0xF),
        (0x00FF_0000, 0x4),
        (0x0000_0000, 0x8),
    ]


def field_below(value):
    return value & 0xFFFF < rm.QUANTUM_MIN or value >> 16 < rm.QUANTUM_MIN


def test_quantum_below_minimum_refused(bench):
    """A write that would leave a quantum field below the minimum returns pslverr and
    changes nothing, with whole words and with byte strobes. The minimum itself is taken."""
    bench.wait(400)
    expected = []
    for port in (0, 5, 9):
        for offset in QUANTUM_REGISTERS:
            addr = rm.port_reg(port, offset)
            current = 1536 | 1536 << 16
            for value, strb in quantum_writes():
                mask = sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)
                merged = current & ~mask | value & mask
                refused = field_below(merged)
                bench.cfg(addr, value, strb)
                bench.rd(addr)
                expected.append((addr, value, strb, refused))
                if not refused:
                    current = merged
            bench.rd(rm.port_reg(port + 1 if port < 9 else 0, offset))
    bench.run()

    # The rule restated here, so that the model's own refusals are checked too
    writes = bench.log.writes()
    refusals = sum(refused for *_, refused in expected)
    if refusals < len(expected) // 3:
        bench.problems.append(f"only {refusals} of {len(expected)} writes test a refusal")
    for record, (addr, value, strb, refused) in zip(writes, expected):
        if record.slverr != refused:
            bench.problems.append(f"write {addr:03x} {value:08x} strobes {strb:x}: pslverr "
                                  f"{int(record.slverr)}, a field below {rm.QUANTUM_MIN} is "
                                  f"{'refused' if refused else 'taken'}")
    bench.finish()


# First-beat deadline of every frame, one best-effort class on ten ports in step

# The egress MAC keeps its line in 1/25 cycle units, as the testbench does: a byte time at
# 1 Gb/s is 16/25 of a cycle.
SUBCYCLES = 25
BYTE_SUBCYCLES = 16
BEAT_BYTES = 4
DEADLINE_SIZES = {"short": (1533,), "mixed": (1533, 1536)}
DEADLINE_FRAMES = 40
# The window opens with 5 to 8 bytes left, and a MAC asks for the next first beat at the
# earliest 20 cycles after that
WINDOW_TO_ASK_MIN = 20


def ceil_cycles(subcycles):
    return -(-subcycles // SUBCYCLES)


def line_deadlines(sent):
    """Walk one port's frames along a 1 Gb/s line that takes each beat as its first byte
    goes out. For each frame after the first, give (frame, window, asked): the cycle the
    pick window opened, from the beat that left 5 to 8 bytes of the frame before, and the
    cycle in which the MAC asked for the first beat. A frame taken after it was asked for
    is late. Mismatches with the line itself are returned as problems."""
    problems, deadlines = [], []
    start = sent[0].first * SUBCYCLES
    for before, frame in zip(sent, sent[1:]):
        beats = -(-len(before.data) // BEAT_BYTES)
        last_due = ceil_cycles(start + (beats - 1) * BEAT_BYTES * BYTE_SUBCYCLES)
        if before.last != last_due:
            problems.append(f"frame started at {before.first} ended at {before.last}, the "
                            f"line took its last beat in {last_due}")
            start = frame.first * SUBCYCLES
            continue
        window = ceil_cycles(start + (beats - 3) * BEAT_BYTES * BYTE_SUBCYCLES) + 1
        asked = start + (len(before.data) + WIRE_OVERHEAD) * BYTE_SUBCYCLES
        deadlines.append((frame, window, ceil_cycles(asked)))
        if frame.first < ceil_cycles(asked):
            problems.append(f"frame taken at {frame.first}, before the MAC asked in "
                            f"{ceil_cycles(asked)}")
        start = asked if frame.first == ceil_cycles(asked) else frame.first * SUBCYCLES
    return problems, deadlines


def drr_passes(sizes, quantum):
    """Passes without a serve ahead of each take of one backlogged best-effort class, from
    the round-robin rule, with its deficit starting at 0."""
    deficit, passes = 0, []
    for size in sizes:
        count = 0
        while deficit <= 0:
            deficit += quantum
            count += 1
        deficit -= size
        passes.append(count)
    return passes


@pytest.mark.parametrize("sizes, seed", [("short", 1), ("mixed", 2)])
def test_first_beat_deadline_at_minimum_quantum(bench, sizes, seed):
    """Ten ports in step, each sending long frames of one best-effort class at the line to
    its own egress port, every quantum at the minimum. Each port picks its next frame in
    the same cycle as the others, so their first reads meet in the buffer, and every second
    or third pick needs two passes of the round robin. The next first beat of every frame
    must be there by the cycle the 1 Gb/s MAC asks for it, and the egress runs at the
    line."""
    rng = random.Random(3200 + seed)
    bench.cfg(rm.HOLDOFF, 0)
    bench.cfg(rm.MAX_LEN, 1536)
    for port in range(rm.NUM_PORTS):
        for offset in QUANTUM_REGISTERS:
            bench.port_cfg(port, offset, rm.QUANTUM_MIN | rm.QUANTUM_MIN << 16)
    for offset in QUANTUM_REGISTERS:
        bench.rd(rm.port_reg(rng.randrange(rm.NUM_PORTS), offset))
    bench.wait(400)

    # Untagged frames take the default priority of their port, the same on every port
    shift = rng.randrange(1, rm.NUM_PORTS)
    lengths = [rng.choice(DEADLINE_SIZES[sizes]) for _ in range(DEADLINE_FRAMES)]
    for port in range(rm.NUM_PORTS):
        bench.stim.ready(port, "off")
    for index, size in enumerate(lengths):
        for port in range(rm.NUM_PORTS):
            data = frames.plain(size, port, index, tag=0x3200 + seed)
            bench.tx(port, data, 1 << (port + shift) % rm.NUM_PORTS)
    bench.wait(HOLD_CYCLES)
    bench.rd(rm.ID)
    mark = len(bench.apb) - 1
    for port in range(rm.NUM_PORTS):
        bench.stim.ready(port, "line")
    bench.sync()
    bench.settle()
    bench.run()

    log = bench.log
    count = DEADLINE_FRAMES * rm.NUM_PORTS
    problems, delivered = line_rate_checks(bench, count)
    low, high = ingress_rates(bench.stim, log, [(port, range(DEADLINE_FRAMES))
                                                for port in range(rm.NUM_PORTS)])
    problems += rate_problems(low, high)

    # One best-effort class on every port
    classes = {record.cls for records in bench.model.expected_records().values()
               for record in records}
    if len(classes) != 1 or bench.model.is_lossless(next(iter(classes), 0)):
        problems.append(f"frames went to classes {sorted(classes)}, not one best-effort class")

    release = log.apb[mark].cycle
    late, worst, tight, checked = 0, None, 0, 0
    passes = drr_passes(lengths, rm.QUANTUM_MIN)
    takes = defaultdict(set)
    egress_low = 2.0
    for port in range(rm.NUM_PORTS):
        sent = [rx for rx in log.rx if rx.port == port and not rx.abort and rx.first > release]
        if len(sent) != DEADLINE_FRAMES:
            problems.append(f"port {port} sent {len(sent)} of {DEADLINE_FRAMES} frames after "
                            f"the release at {release}")
            continue
        rate, _ = egress_rate(log, port, release, NEVER)
        egress_low = min(egress_low, rate)
        if not 0.999 <= rate <= 1.001:
            problems.append(f"port {port} sent at {rate:.4f} Gb/s from {sent[0].first} to "
                            f"{sent[-1].first}")

        # Deadline of every frame after the first
        line_problems, deadlines = line_deadlines(sent)
        problems += [f"port {port}: {text}" for text in line_problems]
        for number, (frame, window, asked) in enumerate(deadlines, 1):
            checked += 1
            takes[number].add(window)
            if passes[number] == 2 and asked - window == WINDOW_TO_ASK_MIN:
                tight += 1
            if frame.first > asked:
                late += 1
                if worst is None or frame.first - asked > worst[0]:
                    worst = (frame.first - asked, port, number)
                problems.append(f"port {port} frame {number} ({len(sent[number - 1].data)} B "
                                f"before it, {passes[number]} passes): window open in "
                                f"{window}, MAC asked in {asked}, first beat taken in "
                                f"{frame.first}")

    # The case needs the ports in step and picks of two passes at the tightest window
    apart = sorted(number for number, windows in takes.items() if len(windows) != 1)
    if apart:
        problems.append(f"ports out of step at frames {apart[:10]}")
    if tight < rm.NUM_PORTS:
        problems.append(f"only {tight} picks of two passes with the MAC asking "
                        f"{WINDOW_TO_ASK_MIN} cycles after the window opened")

    figure(f"quantum_min_deadline_{sizes}{seed}_frames_checked", checked, "frames")
    figure(f"quantum_min_deadline_{sizes}{seed}_tightest_picks", tight, "picks")
    figure(f"quantum_min_deadline_{sizes}{seed}_late", late, "frames")
    figure(f"quantum_min_deadline_{sizes}{seed}_late_max", worst[0] if worst else 0, "cycles")
    figure(f"quantum_min_deadline_{sizes}{seed}_egress_rate_min", f"{egress_low:.4f}", "Gb/s")
    bench.problems.extend(problems)
    bench.finish()
