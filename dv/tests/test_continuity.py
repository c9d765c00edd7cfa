# Frame continuity at 1 Gb/s egress MACs while the reads of the other ports turn urgent

import random
import re
from collections import defaultdict
from fractions import Fraction
from types import SimpleNamespace

import pytest

import frames
import kf_regmap as rm
from conftest import Miss
from test_latency_random import BEST_EFFORT_PRIOS
from test_load_span import LOAD_WINDOW, LOAD_WORDS, SHARE, beat_shares, ingress_beats
from test_mixed_rate import line_walk
from test_read_review import Sender, check_banks, gaps, sweep
from test_targets import (BUSY_LINE_LIMIT, CTRL, LATENCY_LIMIT, cells, figure,
                          first_cell_banks, goose_like, line_cycles)

BEAT_BYTES = 4
BYTE_SUBCYCLES = 16
SUBCYCLES = 25
WIRE_OVERHEAD = 24
BACKLOG_FRAMES = 6
HSR_HEADER = 6
VLAN_HEADER = 4
STRIP_CTRL = CTRL | rm.VLAN_STRIP << rm.VLAN_SHIFT

# The frame X toward idle port 0 and the bytes that port 0's edit removes ahead of the body
STRIPS = {"both": HSR_HEADER + VLAN_HEADER, "vlan": VLAN_HEADER, "hsr": HSR_HEADER}
X_PORT = 0
X_SOURCE = rm.NUM_EDGE

# Backlog feeder of every busy port. Interlink frames go only to the other interlink, so no
# busy port gets an inserted tag and all nine stay in step. Port 0 feeds none, so the
# frames that set the feeders' banks can go to it.
FEEDERS = {1: 2, 2: 3, 3: 4, 4: 5, 5: 6, 6: 7, 7: 1, 8: 9, 9: 8}
BUSY = tuple(FEEDERS)


def x_frame(strip, size, number, tag):
    """A GOOSE frame of size bytes whose edit toward an edge port strips the given tags."""
    vlan = (5, 100) if strip in ("both", "vlan") else None
    inner = size - (HSR_HEADER if strip != "vlan" else 0)
    data = frames.plain(inner, 0xE1, number, tag=tag, da=frames.GOOSE_DA, vlan=vlan,
                        ethertype=frames.ETYPE_GOOSE)
    if strip != "vlan":
        data = frames.with_hsr(data, number + 1, 0xA)
    assert len(data) == size
    return data


def x_ctrl(strip):
    return CTRL | (rm.VLAN_KEEP if strip == "hsr" else rm.VLAN_STRIP) << rm.VLAN_SHIFT


class Markers:
    """Frames sent, found by egress port and the marker that leads the payload of every
    test frame. Padding changes the tail of a stripped frame, so the tail cannot be used."""

    def __init__(self, log):
        self.found = defaultdict(dict)
        for rx in log.rx:
            if not rx.abort:
                self.found[rx.port][marker_of(rx.data)] = rx

    def get(self, port, data):
        return self.found[port].get(marker_of(data))


def marker_of(data):
    at = 12
    if data[at:at + 2] == b"\x81\x00":
        at += VLAN_HEADER
    if data[at:at + 2] == b"\x89\x2f":
        at += HSR_HEADER
    return data[at + 2:at + 10]


# Offered load over every 64 cycles, counted from the log

def beat_place(first, last, beat, beats, pacing, size):
    """Cycles relative to the frame's first beat between which a beat is taken or offered,
    give or take a cycle, for a port that never held a beat back."""
    if beat == beats - 1:
        return last - first, last - first
    if pacing == "line":
        place = Fraction((size + WIRE_OVERHEAD) * BYTE_SUBCYCLES * beat, beats * SUBCYCLES)
    else:
        place = Fraction(BEAT_BYTES * BYTE_SUBCYCLES * beat, SUBCYCLES)
    return int(place) - 1, -(-place.numerator // place.denominator) + 1


def offered_load(bench, name, ingress_pacing):
    """Words asked of the cell banks in every 64-cycle window against the load of the
    latency bounds. Full-rate ingress ports are counted as test_load_span counts them, held
    beats in the cycle they were offered. A 1 Gb/s port's beat counts in every window that
    holds a cycle within one of its place on the line. A frame that does not keep to its line
    time, a gap among them, counts its largest shares in every window, so the figure is an
    upper bound."""
    log = bench.log
    problems = []
    end = log.done + 1
    starts = [0] * (end + LOAD_WINDOW + 2)
    spread = [0] * (end + 1)

    def add(low, high, share):
        starts[max(0, low - LOAD_WINDOW + 1)] += share
        starts[min(high, end) + 1] -= share

    def add_spread(low, high, shares):
        largest = [0]
        for share in sorted(shares, reverse=True):
            largest.append(largest[-1] + share)
        for start in range(max(0, low - LOAD_WINDOW + 1), min(high, end) + 1):
            inside = min(high, start + LOAD_WINDOW - 1) - max(low, start) + 1
            spread[start] += largest[min(inside, len(shares))]

    full = [port for port, pacing in ingress_pacing.items() if pacing == "full"]
    if full:
        view = SimpleNamespace(
            log=SimpleNamespace(rx_ready=log.rx_ready,
                                txq=[record for record in log.txq if record.port in full]),
            stim=bench.stim)
        for low, high, share in ingress_beats(view, problems):
            add(low, high, share)
    spread_frames = 0
    for record in log.txq:
        pacing = ingress_pacing[record.port]
        if pacing == "full":
            continue
        size = len(bench.stim.frame(record.port, record.index).data)
        shares = beat_shares(size)
        stall = log.stall.get(record.port, 0)
        if stall:
            spread_frames += 1
            add_spread(record.first - stall, record.last, shares)
            continue
        for beat, share in enumerate(shares):
            low, high = beat_place(record.first, record.last, beat, len(shares), pacing, size)
            add(record.first + max(low, 0), record.first + min(high, record.last - record.first),
                share)
    for record in log.rx:
        if record.abort:
            continue
        shares = beat_shares(len(record.data))
        size = len(record.data)
        line_time = Fraction((len(shares) - 1) * BEAT_BYTES * BYTE_SUBCYCLES, SUBCYCLES)
        if abs(record.last - record.first - line_time) > 1:
            spread_frames += 1
            add_spread(record.first, record.last, shares)
            continue
        for beat, share in enumerate(shares):
            low, high = beat_place(record.first, record.last, beat, len(shares), "mac", size)
            add(record.first + max(low, 0), record.first + min(high, record.last - record.first),
                share)

    windows = []
    total = 0
    for start in range(end + 1):
        total += starts[start]
        windows.append(total + spread[start])
    worst_at = max(range(end + 1), key=windows.__getitem__)
    load = Fraction(windows[worst_at], SHARE)
    if load > LOAD_WORDS:
        problems.append(f"{float(load):.3f} words asked in the {LOAD_WINDOW} cycles from "
                        f"{worst_at}, so the stimulus is outside the latency load")
    figure(f"{name}_load_window_max", f"{float(load) / LOAD_WINDOW:.3f}", "words a cycle")
    figure(f"{name}_load_window_at", worst_at, "cycle")
    figure(f"{name}_load_frames_bounded", spread_frames, "frames")
    bench.problems.extend(problems)
    return lambda low, high: float(Fraction(max(windows[max(low, 0):high + 1], default=0),
                                            SHARE * LOAD_WINDOW))


# Continuity at every 1 Gb/s egress MAC

UNDERRUN_AT = re.compile(r"egress port (\d+) underrun at 1 Gb/s: tvalid low for (\d+) cycles "
                         r"from cycle (\d+)")


def continuity(bench, name, least_frames, load):
    """Underruns reported by the testbench, and every frame against the MAC's own walk of
    the line, on all ten egress ports. Each underrun gets the highest load of the 64-cycle
    windows that start in the 128 cycles up to it."""
    log = bench.log
    for error in log.errors:
        match = UNDERRUN_AT.search(error)
        if match:
            cycle = int(match.group(3))
            figure(f"{name}_gap_at_{cycle}_port_{match.group(1)}_load",
                   f"{load(cycle - 2 * LOAD_WINDOW, cycle):.3f}", "words a cycle")
    checked, late, early = line_walk(log, range(rm.NUM_PORTS))
    if checked < least_frames:
        bench.problems.append(f"only {checked} frames on the 1 Gb/s ports, at least "
                              f"{least_frames} planned")
    for port, first, cycles, size in late:
        bench.problems.append(f"port {port}: {size} B frame from cycle {first} ended {cycles} "
                              f"cycles after its line time")
    for port, first, cycles, size in early:
        bench.problems.append(f"port {port}: {size} B frame from cycle {first} ended {cycles} "
                              f"cycles before its line time, the walk drifted")
    found = gaps(log)
    figure(f"{name}_line_frames", checked, "frames")
    figure(f"{name}_late_frames", len(late), "frames")
    figure(f"{name}_gap_max", max(found.values(), default=0), "cycles")
    figure(f"{name}_gap_ports", sorted(found), "ports")


def every_cycle(bench, name):
    """Runs of tvalid low inside a frame at a 1 Gb/s egress MAC, counted in every cycle from
    the first beat taken to tlast, whether or not the MAC asked for a beat in that cycle."""
    runs = bench.log.tvalid_low
    for port, first, cycles, start in runs[:20]:
        bench.problems.append(Miss("continuity", f"port {port}: tvalid low for {cycles} cycles "
                                   f"from cycle {first} inside the frame started in cycle "
                                   f"{start}"))
    figure(f"{name}_tvalid_low_runs", len(runs), "runs")
    figure(f"{name}_tvalid_low_max", max((run[2] for run in runs), default=0), "cycles")
    figure(f"{name}_tvalid_low_ports", sorted({run[0] for run in runs}), "ports")


def latency_checks(bench, name, lossless, idle_ports, load=None):
    """lossless holds (round, ingress port, index, data, egress port). A frame to an idle
    port must leave within 40 cycles of its last byte in, one to a busy port behind at most
    one maximum-size frame. A miss gives the load of the windows that hold the frame's
    last 64 cycles in and its wait, when load is given."""
    log = bench.log
    markers = Markers(log)
    worst = {"idle": -1, "busy": -1}
    for number, port, index, data, dest in lossless:
        arrival = log.completed(port, index)
        rx = markers.get(dest, data)
        if arrival is None or rx is None:
            bench.problems.append(f"round {number}: lossless {port}->{dest} not delivered")
            continue
        kind = "idle" if dest in idle_ports(number) else "busy"
        ahead = [other for other in log.rx if other.port == dest and other is not rx
                 and other.first < rx.first and other.last >= arrival.last]
        if kind == "idle" and ahead:
            bench.problems.append(f"round {number}: port {dest} was not idle when the "
                                  f"lossless frame from port {port} was in")
            continue
        limit = LATENCY_LIMIT if kind == "idle" else BUSY_LINE_LIMIT
        latency = rx.first - arrival.last
        worst[kind] = max(worst[kind], latency)
        if latency > limit:
            around = "" if load is None else \
                f", load {load(arrival.last - LOAD_WINDOW, rx.first):.3f} words a cycle"
            bench.problems.append(Miss("latency", f"round {number}: {len(data)} B lossless "
                                       f"{port}->{dest}, last byte in at {arrival.last}, out at "
                                       f"{rx.first}: {latency} cycles, limit {limit}{around}"))
    for kind, latency in worst.items():
        figure(f"{name}_{kind}_latency_max", latency, "cycles")


def line_egress(bench, pacing):
    bench.cfg(rm.HOLDOFF, 0)
    bench.cfg(rm.RED_CTRL, rm.MODE_HSR)
    bench.pace_all(pacing)
    for port in range(rm.NUM_PORTS):
        bench.stim.ready(port, "line")


# Nine busy ports take their next frames together, and their word 0 reads turn due while
# they wait. Idle port 0 takes X, whose edit strips tags, swept over those takes.

def busy_rounds(bench, sender, backlog_size, backlog_kind, offsets, queue_round,
                aligned=False, rng=None):
    """Rounds in which the nine busy ports start a backlog in one cycle and queue_round
    queues the round's lossless frames after the given delay, as (port, index, data, dest).
    offsets holds the delay and a shift of the round's start by a cycle. A mixed backlog
    carries VLAN tags with best-effort priorities drawn from rng.
    With aligned set, single-cell frames to port 0 first put every feeder's next first cell
    in bank 0. Returns (offset, backlog, lossless) per round."""
    bench.wait(400)
    rounds = []
    for number, (offset, shift) in enumerate(offsets):
        for port in BUSY:
            bench.stim.ready(port, "off")
        if aligned:
            sender.steer(sorted(FEEDERS.values()), 0, 0xE08, X_PORT)
        backlog = {}
        for index in range(BACKLOG_FRAMES):
            for port, feeder in FEEDERS.items():
                count = number * BACKLOG_FRAMES + index
                if backlog_kind == "lossless":
                    data = goose_like(backlog_size, feeder, count, 0xE00)
                elif backlog_kind == "mixed":
                    vlan = (rng.choice(BEST_EFFORT_PRIOS), rng.randint(1, 4094))
                    data = frames.plain(backlog_size, feeder, count, tag=0xE00, vlan=vlan)
                else:
                    data = frames.plain(backlog_size, feeder, count, tag=0xE00)
                sender.tx(feeder, data, 1 << port)
                backlog[data] = port
        bench.sync()
        bench.wait(200 + shift)
        for port in BUSY:
            bench.stim.ready(port, "line")
        rounds.append((offset, backlog, queue_round(number, offset)))
        bench.sync()
        bench.drain(100)
    bench.settle()
    bench.run(keep_errors=True)
    return rounds


def check_busy(bench, rounds):
    """Every busy port still had backlog to send when the round's lossless frames were in."""
    log = bench.log
    markers = Markers(log)
    for offset, backlog, lossless in rounds:
        arrivals = [log.completed(port, index) for port, index, _, _ in lossless]
        if None in arrivals:
            bench.problems.append(f"offset {offset}: a lossless frame was not taken in")
            continue
        end = max(record.last for record in arrivals)
        later = {port for data, port in backlog.items()
                 if markers.get(port, data) and markers.get(port, data).first > end}
        if later != set(BUSY):
            bench.problems.append(f"offset {offset}: ports {sorted(set(BUSY) - later)} had no "
                                  f"backlog left when the lossless frames were in")


def x_phases(bench, rounds):
    """The offsets of the busy ports' nearest first beats from X's first beat, one per
    round in which X left."""
    log = bench.log
    markers = Markers(log)
    starts = sorted(rx.first for rx in log.rx if rx.port in BUSY and not rx.abort)
    phases = set()
    for _, _, lossless in rounds:
        rx = markers.get(X_PORT, lossless[0][2])
        if rx:
            phases.add(min(starts, key=lambda cycle: abs(cycle - rx.first)) - rx.first)
    return phases


def check_aligned(bench, rounds, writers):
    """The busy ports' backlog frames that start together have their first cells in one
    bank, so their word 0 reads meet in that bank, and so do the writers' frames that
    start together. The rule holds only when no frame was dropped."""
    banks = first_cell_banks(bench)
    if any(count for port in range(rm.NUM_PORTS)
           for counter, count in bench.model.counters[port].items()
           if counter.startswith("DROP_")):
        bench.problems.append("frames dropped, so the first-cell banks are unknown")
        return
    found = defaultdict(list)
    for port, index in sorted(banks):
        found[(port, marker_of(bench.stim.frame(port, index).data)[:2])].append(
            banks[(port, index)])
    for tag, ports, count, what in ((b"\x0e\x00", FEEDERS.values(), BACKLOG_FRAMES,
                                     "busy ports' backlog"),
                                    (b"\x0e\x18", writers, FLOOD_FRAMES, "writers'")):
        lists = [found[(port, tag)] for port in ports]
        if any(len(banks_seen) != len(rounds) * count for banks_seen in lists):
            bench.problems.append(f"the {what} frames are missing from the bank count")
        elif len({tuple(banks_seen) for banks_seen in lists}) > 1:
            bench.problems.append(f"the {what} frames start in different banks")


def numbered(rounds):
    return [(number, port, index, data, dest)
            for number, (_, _, lossless) in enumerate(rounds)
            for port, index, data, dest in lossless]


def check_x_length(bench, rounds, strip):
    markers = Markers(bench.log)
    for offset, _, lossless in rounds:
        port, _, data, dest = lossless[0]
        rx = markers.get(dest, data)
        want = max(len(data) - STRIPS[strip], 60)
        if rx and len(rx.data) != want:
            bench.problems.append(f"offset {offset}: X left with {len(rx.data)} bytes, not "
                                  f"{want}")


STRIP_START_SIZE = 100
STRIP_START_BACKLOG = 65
STRIP_START_RUNS = [(strip, kind, "line", "none") for strip in STRIPS
                    for kind in ("best", "lossless")]
STRIP_START_RUNS += [("both", kind, "mac", "none") for kind in ("best", "lossless")]
STRIP_START_RUNS += [(strip, "best", "line", "flood") for strip in STRIPS]
STRIP_START_RUNS += [("both", "best", "mac", "flood")]
STRIP_START_RUNS += [(strip, "best", "line", "held") for strip in STRIPS]
STRIP_START_RUNS += [("both", "best", "mac", "held")]
STRIP_START_RUNS += [("both", "best", pacing, "held65") for pacing in ("line", "mac")]

# Lossless writes at the full stream rate from the nine other ingress ports, from 50 cycles
# after X is queued until about 35 cycles after X's last beat, so that the busy ports' word 0
# reads wait behind them until they are due
FLOOD = {0: 1, 1: 2, 2: 3, 3: 4, 4: 5, 5: 6, 6: 7, 7: 1, 9: 8}
FLOOD_FRAMES = 4
FLOOD_SIZE = 64
FLOOD_LEAD = 50

# Lossless 65-byte frames at the full stream rate from seven ports whose first cells share a
# bank, so two of every frame's three words go to that bank and its holding buffer can
# fill, and the bank alternates from frame to frame. X is 64 or 65 bytes, so its word 1 is
# written at or next to its end, into the bank of every other flood frame. The flood
# starts 0 to 50 cycles after X is queued, a different lead each round.
HELD_FLOOD = {1: 2, 2: 3, 3: 4, 4: 5, 5: 6, 6: 7, 9: 8}
HELD_FLOOD_SIZE = 65
FLOODS = {"flood": FLOOD, "held": HELD_FLOOD, "held65": HELD_FLOOD}
X_SIZES = {"held": 64, "held65": 65}


def strip_start_nine_busy(bench, strip, backlog_kind, pacing, flood, name, x_size, lead,
                          rng=None):
    """The rounds of test_strip_start_nine_busy. x_size(number) gives the size of X and
    lead(number) the cycles from X's start to the writers' start in round number."""
    sender = Sender(bench)
    line_egress(bench, pacing)
    writers = FLOODS.get(flood, {})
    for port in writers:
        bench.pace(port, "full")
    bench.port_cfg(X_PORT, rm.PORT_CTRL, x_ctrl(strip))
    flood_size = FLOOD_SIZE if flood == "flood" else HELD_FLOOD_SIZE

    def queue_round(number, delay):
        bench.wait(94 + delay)
        data = x_frame(strip, x_size(number), number, 0xE10)
        lossless = [(X_SOURCE, sender.tx(X_SOURCE, data, 1 << X_PORT), data, X_PORT)]
        if writers:
            bench.wait(lead(number))
            for count in range(FLOOD_FRAMES):
                for port, dest in writers.items():
                    sender.tx(port, goose_like(flood_size, port, number * FLOOD_FRAMES + count,
                                               0xE18), 1 << dest)
        return lossless

    # Frames with an HSR tag leave on every other cycle against the busy ports' start, so
    # the sweep runs once more with the rounds started a cycle later
    offsets = [(offset, shift) for shift in (0, 1)
               for offset in sweep(line_cycles(STRIP_START_BACKLOG))]
    rounds = busy_rounds(bench, sender, STRIP_START_BACKLOG, backlog_kind, offsets,
                         queue_round, aligned=True, rng=rng)
    check_busy(bench, rounds)
    check_aligned(bench, rounds, writers if flood != "flood" else ())

    # X's first beat against the nearest first beat of a busy port, to show the sweep
    # covers the busy ports' takes
    phases = x_phases(bench, rounds)
    low, high = min(phases, default=0), max(phases, default=0)
    figure(f"{name}_busy_start_minus_x_start", f"{low}..{high}", "cycles")
    figure(f"{name}_busy_start_minus_x_start_missing",
           sorted(set(range(low, high + 1)) - phases), "cycles")
    check_x_length(bench, rounds, strip)
    every_cycle(bench, name)
    latency_checks(bench, name, numbered(rounds), lambda number: {X_PORT})
    load = offered_load(bench, name, {port: "full" if port in writers else pacing
                                      for port in range(rm.NUM_PORTS)})
    continuity(bench, name, len(rounds) * (1 + BACKLOG_FRAMES * len(BUSY)), load)
    figure(f"{name}_rounds", len(rounds), "rounds")
    bench.finish()


@pytest.mark.parametrize("strip,backlog_kind,pacing,flood", STRIP_START_RUNS)
def test_strip_start_nine_busy(bench, strip, backlog_kind, pacing, flood):
    x_size = X_SIZES.get(flood, STRIP_START_SIZE)
    strip_start_nine_busy(bench, strip, backlog_kind, pacing, flood,
                          f"continuity_strip_start_{strip}_{backlog_kind}_{pacing}_{flood}",
                          lambda number: x_size,
                          lambda number: FLOOD_LEAD if flood == "flood" else number * 7 % 51)


# The held case at mac pacing with X of 64 and 65 bytes in turn, the busy ports' backlog in
# random best-effort classes and the writers 0 to 50 cycles after X, at random. Each run
# sweeps X over a pick period twice on its own seed. Two runs start with 64 bytes and two
# with 65, so every offset of each sweep meets both sizes.
HELD_MIXED_RUNS = [pytest.param(seed, first, id=f"{seed:x}")
                   for seed, first in ((0xF00, 0), (0xF01, 1), (0xF02, 0), (0xF09, 1))]
HELD_LEADS = range(0, 51)


@pytest.mark.parametrize("seed,first", HELD_MIXED_RUNS)
def test_strip_held_mixed_classes(bench, seed, first):
    rng = random.Random(seed)
    strip_start_nine_busy(bench, "both", "mixed", "mac", "held",
                          f"continuity_strip_held_mixed_{seed:x}",
                          lambda number: X_SIZES["held"] + (number + first) % 2,
                          lambda number: rng.choice(HELD_LEADS), rng)


# X strips a VLAN and an HSR tag, three beats, so its word 1 read is due as soon as it is
# raised. The rounds move X's first beat against the nine busy ports' takes, so that in some
# of them their word 0 reads turn urgent one cycle after X's word 1 read is raised and go
# ahead of it. tvalid is checked in every cycle of every frame.

EVERY_CYCLE_RUNS = [("lossless", "line"), ("best", "line"), ("lossless", "mac")]
# Busy first beat less X's first beat in the rounds of that case, 14 when X's first beat
# comes five cycles after the ready of its word 0 and less when it comes later. Phases of 8
# and 9 are never seen, because the busy ports' word 0 reads then go ahead of X's and push
# its first beat back.
EVERY_CYCLE_PHASES = range(10, 17)


@pytest.mark.parametrize("backlog_kind,pacing", EVERY_CYCLE_RUNS)
def test_strip_start_every_cycle(bench, backlog_kind, pacing):
    sender = Sender(bench)
    line_egress(bench, pacing)
    bench.port_cfg(X_PORT, rm.PORT_CTRL, x_ctrl("both"))

    def queue_round(number, delay):
        bench.wait(94 + delay)
        data = x_frame("both", STRIP_START_SIZE, number, 0xEC0)
        return [(X_SOURCE, sender.tx(X_SOURCE, data, 1 << X_PORT), data, X_PORT)]

    offsets = [(offset, shift) for shift in (0, 1)
               for offset in sweep(line_cycles(STRIP_START_BACKLOG))]
    rounds = busy_rounds(bench, sender, STRIP_START_BACKLOG, backlog_kind, offsets,
                         queue_round, aligned=True)
    name = f"continuity_every_cycle_{backlog_kind}_{pacing}"
    check_busy(bench, rounds)
    check_aligned(bench, rounds, ())
    check_x_length(bench, rounds, "both")

    # Phases of X's first beat against the busy ports' nearest first beat
    phases = x_phases(bench, rounds)
    missing = sorted(set(EVERY_CYCLE_PHASES) - phases)
    figure(f"{name}_busy_start_minus_x_start",
           f"{min(phases, default=0)}..{max(phases, default=0)}", "cycles")
    figure(f"{name}_case_phases_missing", missing, "cycles")
    if missing:
        bench.problems.append(f"busy first beats {missing} cycles after X's first beat never "
                              f"seen, so the sweep missed the case")

    every_cycle(bench, name)
    latency_checks(bench, name, numbered(rounds), lambda number: {X_PORT})
    load = offered_load(bench, name, {port: pacing for port in range(rm.NUM_PORTS)})
    continuity(bench, name, len(rounds) * (1 + BACKLOG_FRAMES * len(BUSY)), load)
    figure(f"{name}_rounds", len(rounds), "rounds")
    bench.finish()


# Ten single-cell GOOSE frames end in one cycle with every first cell in one bank, so their
# final words wait in a holding buffer when the ports read them. X goes to idle port 0,
# whose edit strips its tags, and the other nine to the busy ports, which take them at
# their next pick. Two-cell backlog frames keep the banks of the rounds alternating.

HELD_BACKLOG = 130
HELD_DESTINATIONS = {0: 9, 1: 2, 2: 3, 3: 4, 4: 5, 5: 6, 6: 7, 7: 1, 9: 8}
HELD_RUNS = [("both", 64, "line"), ("both", 65, "line"), ("hsr", 64, "line"),
             ("vlan", 65, "line"), ("both", 64, "mac"), ("both", 65, "mac")]


@pytest.mark.parametrize("strip,size,pacing", HELD_RUNS)
def test_held_word_strip_nine_busy(bench, strip, size, pacing):
    sender = Sender(bench)
    line_egress(bench, pacing)
    bench.port_cfg(X_PORT, rm.PORT_CTRL, x_ctrl(strip))
    sender.steer(range(rm.NUM_PORTS), 0, 0xE20, 1)
    bench.sync()

    def queue_round(number, delay):
        bench.wait(94 + delay)
        data = x_frame(strip, size, number, 0xE30)
        lossless = [(X_SOURCE, sender.tx(X_SOURCE, data, 1 << X_PORT), data, X_PORT)]
        for port, dest in HELD_DESTINATIONS.items():
            if port >= rm.NUM_EDGE:
                data = frames.with_hsr(goose_like(size - HSR_HEADER, 0xE2, number, 0xE38),
                                       number + 1, 0xB)
            else:
                data = goose_like(size, port, number, 0xE38)
            lossless.append((port, sender.tx(port, data, 1 << dest), data, dest))
        return lossless

    offsets = [(offset, 0) for offset in sweep(line_cycles(HELD_BACKLOG))]
    rounds = busy_rounds(bench, sender, HELD_BACKLOG, "best", offsets, queue_round)
    name = f"continuity_held_word_{strip}_{size}_{pacing}"
    check_busy(bench, rounds)
    check_banks(bench, rounds, lambda number: number % 2)
    check_x_length(bench, rounds, strip)

    # The ten frames end in one cycle
    log = bench.log
    apart = max((max(ends) - min(ends) for ends in
                 ([log.completed(port, index).last for port, index, _, _ in lossless
                   if log.completed(port, index)] for _, _, lossless in rounds) if ends),
                default=-1)
    figure(f"{name}_end_spread_max", apart, "cycles")
    if apart != 0:
        bench.problems.append(f"the lossless frames of a round ended up to {apart} cycles "
                              f"apart")
    latency_checks(bench, name, numbered(rounds), lambda number: {X_PORT})
    load = offered_load(bench, name, {port: pacing for port in range(rm.NUM_PORTS)})
    continuity(bench, name, len(rounds) * (rm.NUM_PORTS + BACKLOG_FRAMES * len(BUSY)), load)
    figure(f"{name}_rounds", len(rounds), "rounds")
    bench.finish()


# Every ingress port writes at the full stream rate, best-effort or SV frames of whole words
# and then one GOOSE frame each, the ten GOOSE frames ending in one cycle. SV frames are
# lossless below GOOSE, so their words too can wait in a holding buffer. Every egress MAC takes
# at 1 Gb/s, the edge ports strip the VLAN tag and frames from the interlinks carry an HSR
# tag that is stripped toward the edge. Two or three egress ports get no best-effort frame
# in a round and take their GOOSE frame idle.

FULL_ROUNDS = 40
FULL_SIZES = (64, 65, 96, 97, 128)
FULL_COMMON = range(2, 5)
FULL_QUIET = 70
# Three frames of one cell or one of two cells take the same 48 beats, and set the bank of
# the GOOSE frame's first cell
STEER_ODD = (64, 64, 64)
STEER_EVEN = (192,)


KINDS = {"best": (0, frames.ETYPE_TEST, None), "sv": (4, frames.ETYPE_SV, frames.SV_DA),
         "goose": (5, frames.ETYPE_GOOSE, frames.GOOSE_DA)}


def full_rate_frame(source, size, number, tag, kind):
    """A VLAN-tagged frame, best effort, SV or GOOSE. A lossless frame from an interlink
    carries an HSR tag as well."""
    pcp, ethertype, da = KINDS[kind]
    vlan = (pcp, 200)
    if source >= rm.NUM_EDGE and kind != "best":
        inner = frames.plain(size - HSR_HEADER, source, number, tag=tag, da=da, vlan=vlan,
                             ethertype=ethertype)
        return frames.with_hsr(inner, number + 1, 0xA if source == rm.NUM_EDGE else 0xB)
    return frames.plain(size, source, number, tag=tag, da=da, vlan=vlan, ethertype=ethertype)


@pytest.mark.parametrize("banks,background", [("one", "best"), ("split", "best"),
                                               ("one", "sv"), ("split", "sv")])
def test_full_rate_writes(bench, banks, background):
    rng = random.Random(0xE40 + (banks == "one") + 2 * (background == "sv"))
    sender = Sender(bench)
    bench.cfg(rm.HOLDOFF, 0)
    bench.cfg(rm.RED_CTRL, rm.MODE_HSR)
    for port in range(rm.NUM_EDGE):
        bench.port_cfg(port, rm.PORT_CTRL, STRIP_CTRL)
    bench.pace_all("full")
    for port in range(rm.NUM_PORTS):
        bench.stim.ready(port, "line")
    bench.wait(400)

    ports = list(range(rm.NUM_PORTS))
    lossless = []
    quiet_ports = {}
    number = 0
    for round_number in range(FULL_ROUNDS):
        quiet = rng.sample(ports, rng.choice((2, 3)))
        quiet_ports[round_number] = set(quiet)
        busy = [port for port in ports if port not in quiet]
        size = rng.choice(FULL_SIZES)
        common = [rng.randrange(64, 257, 32) for _ in range(rng.choice(FULL_COMMON))]
        while True:
            dests = rng.sample(ports, len(ports))
            if all(source != dest for source, dest in zip(ports, dests)):
                break
        target = round_number % 2
        for port in ports:
            # Edge frames go to no interlink, where HSR mode would hold them for own posts
            sinks = [sink for sink in busy if sink != port
                     and (port >= rm.NUM_EDGE or sink < rm.NUM_EDGE)]
            for frame_size in common:
                number += 1
                sender.tx(port, full_rate_frame(port, frame_size, number, 0xE50, background),
                          1 << rng.choice(sinks))
            before = sender.bank(port)
            bank = before if banks == "split" and rng.random() < 0.5 else target
            steer = STEER_ODD if before != bank else STEER_EVEN
            for frame_size in steer:
                number += 1
                sender.tx(port, full_rate_frame(port, frame_size, number, 0xE58, background),
                          1 << rng.choice(sinks))
            number += 1
            data = full_rate_frame(port, size, number, 0xE60, "goose")
            index = sender.tx(port, data, 1 << dests[port])
            lossless.append((round_number, port, index, data, dests[port]))
        bench.sync()
        bench.drain(FULL_QUIET)
    bench.settle()
    bench.run(keep_errors=True)

    name = f"continuity_full_rate_{banks}_{background}"
    log = bench.log
    ends = defaultdict(list)
    for round_number, port, index, _, _ in lossless:
        record = log.completed(port, index)
        if record:
            ends[round_number].append(record.last)
    apart = [max(cycles) - min(cycles) for cycles in ends.values()]
    figure(f"{name}_goose_end_spread", f"{min(apart, default=-1)}..{max(apart, default=-1)}",
           "cycles")
    figure(f"{name}_ingress_stall_max", max(log.stall.values(), default=0), "cycles")
    if banks == "one":
        check_banks(bench, [(number, None, [entry[1:] for entry in lossless
                                            if entry[0] == number])
                            for number in range(FULL_ROUNDS)], lambda number: number % 2)
    load = offered_load(bench, name, {port: "full" for port in range(rm.NUM_PORTS)})
    latency_checks(bench, name, lossless, lambda number: quiet_ports[number], load)
    continuity(bench, name, len(lossless), load)
    figure(f"{name}_goose_frames", len(lossless), "frames")
    bench.finish()


# Ten ingress ports write at the full stream rate up to untagged GOOSE frames that end in one
# cycle L. Seven busy 1 Gb/s ports run a best-effort backlog in step and take at their next
# pick the SV frames sent ahead of the GOOSE frames, so their reads are lossless and start in
# the bank of V's word 0. V is the 65-byte frame of interlink 9 to idle port 7. With a lag the
# other nine GOOSE frames are a beat longer, so V starts last and its first cell is asked for
# last. The rounds move L over the busy ports' takes.

LAST_GRANT_BUSY = tuple(range(7))
LAST_GRANT_FEEDERS = {port: (port + 1) % 7 for port in LAST_GRANT_BUSY}
LAST_GRANT_GOOSE = {**{port: (port + 3) % 7 for port in LAST_GRANT_BUSY}, 7: 8, 8: 9, 9: 7}
LAST_GRANT_IDLE = {7, 8, 9}
V_PORT = 9
V_SIZE = 65
LAST_GRANT_BACKLOG = 65
LAST_GRANT_START = 100
# SV first beats this many cycles after L, which puts their takes just before L or in it
SV_TAKEN = range(0, 31)
LAST_GRANT_LEAST_BUSY = 5


@pytest.mark.parametrize("lag", [0, 1, 2])
def test_full_rate_writes_last_grant(bench, lag):
    sender = Sender(bench)
    bench.cfg(rm.HOLDOFF, 0)
    bench.pace_all("full")
    for port in range(rm.NUM_PORTS):
        bench.stim.ready(port, "line")
    bench.wait(400)

    rounds = []
    offsets = list(sweep(line_cycles(LAST_GRANT_BACKLOG)))
    for number, offset in enumerate(offsets):
        target = number % 2
        for port in LAST_GRANT_BUSY:
            bench.stim.ready(port, "off")
        for index in range(BACKLOG_FRAMES):
            for port, feeder in LAST_GRANT_FEEDERS.items():
                sender.tx(feeder, frames.plain(LAST_GRANT_BACKLOG, feeder,
                                               number * BACKLOG_FRAMES + index, tag=0xEB0),
                          1 << port)
        bench.sync()
        bench.wait(200)
        for port in LAST_GRANT_BUSY:
            bench.stim.ready(port, "line")
        bench.wait(LAST_GRANT_START + offset)

        # Same beats on every port, so the GOOSE frames end together. The steer frames put
        # each SV frame's first cell, and so the GOOSE frame's, in the round's bank.
        sv = []
        goose = []
        for port in range(rm.NUM_PORTS):
            sink = LAST_GRANT_BUSY[(port + 1) % len(LAST_GRANT_BUSY)]
            before = sender.bank(port)
            for size in STEER_ODD if before != target else STEER_EVEN:
                sender.tx(port, frames.plain(size, port, sender.taken[port], tag=0xEB8),
                          1 << sink)
            data = frames.plain(64, port, number, tag=0xEC8, da=frames.SV_DA,
                                ethertype=frames.ETYPE_SV)
            sv.append((port, sender.tx(port, data, 1 << sink), data, sink))
            ahead = 64 + (BEAT_BYTES * lag if port == V_PORT else 0)
            sender.tx(port, frames.plain(ahead, port, sender.taken[port], tag=0xEB8), 1 << sink)
            size = V_SIZE + (0 if port == V_PORT else BEAT_BYTES * lag)
            data = goose_like(size, port, number, 0xED0)
            dest = LAST_GRANT_GOOSE[port]
            goose.append((number, port, sender.tx(port, data, 1 << dest), data, dest))
        rounds.append((offset, sv, goose))
        bench.sync()
        bench.drain(100)
    bench.settle()
    bench.run(keep_errors=True)

    name = f"continuity_last_grant_lag_{lag}"
    log = bench.log
    markers = Markers(log)
    check_banks(bench, [(offset, None, [entry[1:] for entry in goose] + sv)
                        for offset, sv, goose in rounds], lambda number: number % 2)

    # A round reaches the case when the ten GOOSE frames end in one cycle L, V starts last,
    # port 7 is idle and at least five busy ports start their SV frames just after L
    reached = []
    taken = []
    for offset, sv, goose in rounds:
        records = {port: log.completed(port, index) for _, port, index, _, _ in goose}
        if None in records.values():
            continue
        ends = {record.last for record in records.values()}
        v_first = records[V_PORT].first
        others_first = max(record.first for port, record in records.items() if port != V_PORT)
        end = ends.pop() if len(ends) == 1 else None
        if end is None or v_first - others_first != lag:
            continue
        busy_taken = set()
        for port, index, data, sink in sv:
            rx = markers.get(sink, data)
            if rx and rx.first - end in SV_TAKEN:
                busy_taken.add(sink)
        taken.append(len(busy_taken))
        if len(busy_taken) >= LAST_GRANT_LEAST_BUSY:
            v_rx = markers.get(7, goose[V_PORT][3])
            if v_rx:
                reached.append((offset, v_rx.first - end))
    figure(f"{name}_rounds", len(rounds), "rounds")
    figure(f"{name}_aligned_rounds", len(taken), "rounds")
    figure(f"{name}_busy_sv_taken_max", max(taken, default=0), "ports")
    figure(f"{name}_reached_rounds", len(reached), "rounds")
    figure(f"{name}_v_latency_reached", f"{min((latency for _, latency in reached), default=-1)}"
           f"..{max((latency for _, latency in reached), default=-1)}", "cycles")
    v_all = [markers.get(7, goose[V_PORT][3]).first - log.completed(V_PORT, goose[V_PORT][2]).last
             for _, _, goose in rounds
             if markers.get(7, goose[V_PORT][3]) and log.completed(V_PORT, goose[V_PORT][2])]
    figure(f"{name}_v_latency_max", max(v_all, default=-1), "cycles")
    figure(f"{name}_ingress_stall_max", max(log.stall.values(), default=0), "cycles")
    if not reached:
        bench.problems.append("no round had the GOOSE frames ending together, V last and five "
                              "busy ports just taking SV frames")

    lossless = [entry for _, _, goose in rounds for entry in goose]
    load = offered_load(bench, name, {port: "full" for port in range(rm.NUM_PORTS)})
    latency_checks(bench, name, lossless, lambda number: LAST_GRANT_IDLE, load)
    every_cycle(bench, name)
    continuity(bench, name, len(lossless), load)
    bench.finish()


# Egress port 5 flushes short frames with TX_EN clear just as seven ports at the full AXI rate
# end long frames together, so the free engine is behind and the flushed frames' releases
# wait. TX_EN is set again and port 5, its MAC at 1 Gb/s, takes a 60-byte GOOSE frame whose
# VLAN and HSR tags it strips. The stored frame has two words, so word 1 is its last word and
# is read before the plan is in. The rounds move the GOOSE frame against the flush.

RELEASE_PORT = 5
RELEASE_LONG = {0: 1, 1: 2, 2: 3, 3: 4, 4: 6, 6: 7, 7: 0}
RELEASE_LONG_SIZE = 1518
RELEASE_SHORT_SIZE = 60
# Eight flushed frames, one release each, fill the reader's release FIFO. With more, the
# flush stops at eight until the free engine catches up, and the rest are sent once TX_EN is
# set again.
RELEASE_WAITING = 8
RELEASE_SHORT_SOURCES = (0, 1, 2, 3, 4, 6, 7, 0)
RELEASE_SHORT_AT = 360
RELEASE_GOOSE_SIZE = 60
RELEASE_DELAYS = range(40, 240, 4)


def held_cells(bench, cycle, markers):
    """Cells of every frame that had started in by cycle and had not yet left every egress
    port it went to, an upper bound on the cells the buffer may hold then."""
    log = bench.log
    held = 0
    for record in log.txq:
        if record.first > cycle:
            continue
        frame = bench.stim.frame(record.port, record.index)
        dests = [port for port in range(rm.NUM_PORTS) if frame.dest >> port & 1]
        leaving = [markers.get(port, frame.data) for port in dests]
        if record.last >= cycle or any(rx and rx.last >= cycle for rx in leaving):
            held += cells(len(frame.data))
    return held


def test_early_word_release_wait(bench):
    bench.cfg(rm.HOLDOFF, 0)
    bench.cfg(rm.RED_CTRL, rm.MODE_HSR)
    bench.pace_all("full")
    for port in range(rm.NUM_PORTS):
        bench.stim.ready(port, "line")
    bench.wait(400)

    rounds = []
    for number, delay in enumerate(RELEASE_DELAYS):
        for port in RELEASE_LONG:
            bench.stim.ready(port, "off")
        for port, feeder in RELEASE_LONG.items():
            bench.tx(feeder, frames.plain(RELEASE_LONG_SIZE, feeder, number, tag=0xEE0),
                     1 << port)
        bench.port_cfg(RELEASE_PORT, rm.PORT_CTRL, x_ctrl("both") & ~rm.TX_EN)
        bench.sync()
        bench.wait(50)
        for port in RELEASE_LONG:
            bench.stim.ready(port, "on")
        bench.wait(RELEASE_SHORT_AT)
        short = []
        for count, port in enumerate(RELEASE_SHORT_SOURCES):
            data = frames.plain(RELEASE_SHORT_SIZE, port, number * RELEASE_WAITING + count,
                                tag=0xEE8)
            short.append((port, len(bench.stim.frames[port]), data))
            bench.tx(port, data, 1 << RELEASE_PORT)
        bench.wait(delay)
        bench.port_cfg(RELEASE_PORT, rm.PORT_CTRL, x_ctrl("both"))
        status = len(bench.apb)
        bench.rd(rm.STATUS, check=False)
        data = x_frame("both", RELEASE_GOOSE_SIZE, number, 0xEF0)
        goose = (number, X_SOURCE, len(bench.stim.frames[X_SOURCE]), data, RELEASE_PORT)
        bench.tx(X_SOURCE, data, 1 << RELEASE_PORT)
        rounds.append((delay, short, goose, status))
        bench.sync()
        bench.drain(100)
    # Port 5's transmit counters are checked below, because the specification does not say
    # how long the flush may take, so a short frame may be taken after TX_EN is set again
    bench.sync()
    bench.drain()
    bench.read_counters([port for port in range(rm.NUM_PORTS) if port != RELEASE_PORT])
    end_status = len(bench.apb) - 2
    transmit = {}
    for counter in ("TX_FRAMES", "TX_FLUSH"):
        transmit[counter] = len(bench.apb)
        bench.rd(rm.stat_reg(RELEASE_PORT, counter), check=False)
    bench.run(keep_errors=True)

    name = "continuity_early_word_release"
    log = bench.log
    markers = Markers(log)

    # A round reaches the case when every short frame was flushed, port 5 was idle when the
    # GOOSE frame was in, and the buffer still held at least eight cells of frames that had
    # left, so their releases had not all been freed
    waiting = []
    flush_to_goose = []
    sent_rounds = set()
    sent = 0
    unflushed_for = []
    for number, (delay, short, goose, status) in enumerate(rounds):
        seen = sum(1 for _, _, data in short if markers.get(RELEASE_PORT, data))
        sent += seen
        if seen:
            sent_rounds.add(number)
            unflushed_for.append(log.apb[status].cycle
                                 - max(log.completed(port, index).last
                                       for port, index, _ in short))
            continue
        read = log.apb[status]
        free = read.data >> 16 & 0xFFF
        waiting.append(rm.NUM_CELLS - free - held_cells(bench, read.cycle, markers))
        arrival = log.completed(goose[1], goose[2])
        shorts_in = max(log.completed(port, index).last for port, index, _ in short
                        if log.completed(port, index))
        if arrival:
            flush_to_goose.append(arrival.last - shorts_in)
    figure(f"{name}_rounds", len(rounds), "rounds")
    figure(f"{name}_unreturned_cells", f"{min(waiting, default=-1)}..{max(waiting, default=-1)}",
           "cells")
    figure(f"{name}_short_in_to_goose_in",
           f"{min(flush_to_goose, default=-1)}..{max(flush_to_goose, default=-1)}", "cycles")
    reached = sum(1 for cells_left in waiting if cells_left >= RELEASE_WAITING)
    figure(f"{name}_reached_rounds", reached, "rounds")
    figure(f"{name}_rounds_short_sent", len(sent_rounds), "rounds")
    figure(f"{name}_short_sent", sent, "frames")
    figure(f"{name}_short_in_to_tx_en_when_sent", max(unflushed_for, default=-1), "cycles")
    if not reached:
        bench.problems.append(f"no round had {RELEASE_WAITING} cells of sent frames still "
                              f"unreturned when the GOOSE frame was queued")

    # Frame sent whole, stripped and padded to 60 bytes
    for delay, _, goose, _ in rounds:
        rx = markers.get(RELEASE_PORT, goose[3])
        if rx and len(rx.data) != RELEASE_GOOSE_SIZE:
            bench.problems.append(f"delay {delay}: GOOSE frame left with {len(rx.data)} bytes")

    free_end = log.apb[end_status].data >> 16 & 0xFFF
    figure(f"{name}_free_cells_end", free_end, "cells")
    if free_end != rm.NUM_CELLS:
        bench.problems.append(f"FREE_CELLS {free_end} after the drain")
    # Every short frame sent once or counted in TX_FLUSH once
    frames_read = log.apb[transmit["TX_FRAMES"]].data
    flush_read = log.apb[transmit["TX_FLUSH"]].data
    shorts = len(rounds) * RELEASE_WAITING
    figure(f"{name}_tx_flush", flush_read, "frames")
    if frames_read != len(rounds) + sent or flush_read != shorts - sent:
        bench.problems.append(f"port 5 counted {frames_read} frames sent and {flush_read} "
                              f"flushed, {len(rounds) + sent} and {shorts - sent} seen")

    load = offered_load(bench, name, {port: "full" for port in range(rm.NUM_PORTS)})
    latency_checks(bench, name, [goose for _, _, goose, _ in rounds],
                   lambda number: set() if number in sent_rounds else {RELEASE_PORT}, load)
    every_cycle(bench, name)
    found = gaps(log)
    figure(f"{name}_gap_max", max(found.values(), default=0), "cycles")
    if found:
        bench.problems.append(f"underruns on ports {sorted(found)}")

    # The model flushes every short frame, so on port 5 the short frames seen are taken out of
    # the compare, and are each seen once at most
    short_data = {data for _, short, _, _ in rounds for _, _, data in short}
    seen_port = bench.log.frames(RELEASE_PORT)
    if len(seen_port) != len(set(seen_port)):
        bench.problems.append("a frame left port 5 twice")
    egress = bench.egress
    bench.egress = lambda: {port: [data for data in found_data
                                   if port != RELEASE_PORT or data not in short_data]
                            for port, found_data in egress().items()}
    bench.finish()


# Port 0 sends long frames at 1 Gb/s while the other nine egress ports start GOOSE frames
# one after another, every round moving them against port 0's word reads

LONG_SIZE = 1518
LONG_FRAMES = 10
LONG_PERIOD = 101
LONG_SOURCE = 1
OTHERS = {0: 1, 2: 3, 3: 4, 4: 5, 5: 6, 6: 7, 7: 2, 8: 9, 9: 8}
OTHER_SIZE = 65


@pytest.mark.parametrize("stagger,pacing", [(1, "line"), (0, "line"), (1, "mac")])
def test_long_frame_nine_starts(bench, stagger, pacing):
    line_egress(bench, pacing)
    for port in range(rm.NUM_EDGE):
        bench.port_cfg(port, rm.PORT_CTRL, STRIP_CTRL)
    bench.wait(400)

    # Long frames to port 0, GOOSE and best effort in turn, each stripped of its VLAN tag
    long_frames = []
    for number in range(LONG_FRAMES):
        data = full_rate_frame(LONG_SOURCE, LONG_SIZE, number, 0xE70,
                               "goose" if number % 2 == 0 else "best")
        long_frames.append((LONG_SOURCE, len(bench.stim.frames[LONG_SOURCE]), data, 0))
        bench.tx(LONG_SOURCE, data, 1 << 0)

    # Nine GOOSE frames a round, ending one a cycle apart, or in one cycle
    span = LONG_FRAMES * line_cycles(LONG_SIZE)
    lossless = []
    for number in range(span // LONG_PERIOD):
        for source, dest in OTHERS.items():
            data = full_rate_frame(source, OTHER_SIZE, number, 0xE78, "goose")
            lossless.append((number, source, len(bench.stim.frames[source]), data, dest))
            bench.tx(source, data, 1 << dest)
            bench.wait(stagger)
        bench.wait(LONG_PERIOD - stagger * len(OTHERS))
    bench.settle()
    bench.run(keep_errors=True)

    name = f"continuity_long_{stagger}_{pacing}"
    markers = Markers(bench.log)
    long_out = [markers.get(0, data) for _, _, data, _ in long_frames]
    if None in long_out:
        bench.problems.append("a long frame did not leave port 0")
    elif any(len(rx.data) != LONG_SIZE - VLAN_HEADER for rx in long_out):
        bench.problems.append("a long frame left port 0 with its VLAN tag")
    else:
        busy = (long_out[0].first, long_out[-1].last)
        during = sum(1 for _, port, index, _, _ in lossless
                     if bench.log.completed(port, index)
                     and busy[0] < bench.log.completed(port, index).last < busy[1])
        figure(f"{name}_goose_during_long", during, "frames")
        if during < len(lossless) * 3 // 4:
            bench.problems.append(f"only {during} of {len(lossless)} GOOSE frames ended "
                                  f"while port 0 sent its long frames")
    latency_checks(bench, name, lossless, lambda number: set(OTHERS.values()))
    load = offered_load(bench, name, {port: pacing for port in range(rm.NUM_PORTS)})
    continuity(bench, name, len(lossless) + LONG_FRAMES, load)
    bench.finish()


# Every egress port idle. Ten GOOSE frames a round, one from each port, with the frame from
# interlink 9 to an edge port, whose edit strips both tags, ending the given cycles after
# the other nine. Each round puts every first cell in one bank.

IDLE_SIZES = (64, 65, 96, 100)
IDLE_LAGS = range(-4, 16)


@pytest.mark.parametrize("pacing", ["line", "mac", "full"])
def test_ten_idle_strip_last(bench, pacing):
    rng = random.Random(0xE90 + ("line", "mac", "full").index(pacing))
    sender = Sender(bench)
    line_egress(bench, pacing)
    for port in range(rm.NUM_EDGE):
        bench.port_cfg(port, rm.PORT_CTRL, STRIP_CTRL)
    bench.wait(400)

    last = rm.NUM_PORTS - 1
    lossless = []
    lags = []
    number = 0
    for size in IDLE_SIZES:
        for lag in IDLE_LAGS:
            sender.steer(range(rm.NUM_PORTS), number % 2, 0xE98, 0)
            bench.sync()
            bench.drain(100)
            while True:
                dests = rng.sample(range(rm.NUM_PORTS), rm.NUM_PORTS)
                if all(source != dest for source, dest in enumerate(dests)) \
                        and dests[last] < rm.NUM_EDGE:
                    break
            order = [port for port in range(rm.NUM_PORTS) if port != last]
            timed = [(0, port) for port in order] + [(lag, last)]
            now = min(start for start, _ in timed)
            for start, port in sorted(timed):
                if start > now:
                    bench.wait(start - now)
                    now = start
                data = full_rate_frame(port, size, number, 0xEA0, "goose")
                index = sender.tx(port, data, 1 << dests[port])
                lossless.append((number, port, index, data, dests[port]))
            lags.append(lag)
            bench.sync()
            bench.drain(100)
            number += 1
    bench.settle()
    bench.run(keep_errors=True)

    name = f"continuity_ten_idle_{pacing}"
    log = bench.log
    check_banks(bench, [(number, None, [entry[1:] for entry in lossless if entry[0] == number])
                        for number in range(len(lags))], lambda number: number % 2)

    # The frame from port 9 ends lag cycles after the other nine, which end together
    found = set()
    for number, lag in enumerate(lags):
        ends = {port: log.completed(port, index).last
                for round_number, port, index, _, _ in lossless
                if round_number == number and log.completed(port, index)}
        if len(ends) == rm.NUM_PORTS:
            others = {cycle for port, cycle in ends.items() if port != last}
            if len(others) == 1:
                found.add(ends[last] - others.pop())
    figure(f"{name}_lags", f"{min(found, default=0)}..{max(found, default=0)} in "
           f"{len(found)} values", "cycles")
    if pacing != "full" and len(found) != len(IDLE_LAGS):
        bench.problems.append(f"lags {sorted(found)} seen, {list(IDLE_LAGS)} planned")
    latency_checks(bench, name, lossless, lambda number: set(range(rm.NUM_PORTS)))
    load = offered_load(bench, name, {port: pacing for port in range(rm.NUM_PORTS)})
    continuity(bench, name, len(lossless), load)
    figure(f"{name}_rounds", len(lags), "rounds")
    bench.finish()
