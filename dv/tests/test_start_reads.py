# Start reads of idle ports against the word reads of a frame already leaving

import re

import pytest

import frames
import kf_regmap as rm
from conftest import PACINGS, Miss
from test_latency_random import last_beat_cycle
from test_read_review import Tails, gaps, strip_frame
from test_targets import CTRL, LATENCY_LIMIT, figure, goose_like, sent_frames

# X goes from interlink 8 to edge port 7, and every other port sends one GOOSE frame to
# another idle port, none to port 7 or back to itself
X_SOURCE = rm.NUM_EDGE
X_PORT = 7
OTHERS = {0: 1, 1: 2, 2: 3, 3: 4, 4: 5, 5: 6, 6: 8, 7: 9, 9: 0}
X_SIZE = 100
OTHER_SIZE = 64
BEATS = {size: -(-size // 4) for size in (X_SIZE, OTHER_SIZE)}
SV_PRIO = 5
GAP_START = re.compile(r"egress port (\d+) underrun at 1 Gb/s: tvalid low for (\d+) cycles "
                       r"from cycle (\d+)")

# X as stored, the VLAN mode of port 7 and the bytes its edit removes
STRIPS = {
    "both": (lambda number: strip_frame(number), rm.VLAN_STRIP, 10),
    "vlan": (lambda number: frames.plain(X_SIZE, 0xE1, number, tag=0xC10, da=frames.GOOSE_DA,
                                         vlan=(5, 100), ethertype=frames.ETYPE_GOOSE),
             rm.VLAN_STRIP, 4),
    "hsr": (lambda number: strip_frame(number), rm.VLAN_KEEP, 6),
}
# Last beat of the first of the nine frames against X's last beat, and the cycle of the
# pause release against the cycle of X's queue command
ARRIVAL_OFFSETS = range(-4, 41)
RELEASE_DELAYS = range(0, 61)


def setup(bench, strip, others_ready, pacing="full"):
    bench.cfg(rm.RED_CTRL, rm.MODE_HSR)
    bench.cfg(rm.HOLDOFF, 0)
    bench.port_cfg(X_PORT, rm.PORT_CTRL, CTRL | STRIPS[strip][1] << rm.VLAN_SHIFT)
    bench.pace_all(PACINGS[pacing][0])
    for port in range(rm.NUM_PORTS):
        bench.stim.ready(port, "line" if port == X_PORT else others_ready)
    bench.wait(400)


def queue_x(bench, strip, number):
    data = STRIPS[strip][0](number)
    assert len(data) == X_SIZE
    index = len(bench.stim.frames[X_SOURCE])
    bench.tx(X_SOURCE, data, 1 << X_PORT)
    return index, data


def gap_rounds(log, rounds):
    """Underruns by round, a round spanning from its X queue cycle to the next round's."""
    found = []
    for error in log.errors:
        match = GAP_START.search(error)
        if match:
            found.append((int(match.group(1)), int(match.group(2)), int(match.group(3))))
    starts = [start for start, _ in rounds] + [1 << 62]
    by_round = {}
    for port, cycles, cycle in found:
        for number, (start, key) in enumerate(rounds):
            if start <= cycle < starts[number + 1]:
                by_round.setdefault(key, []).append((port, cycles))
    return by_round


def x_checks(bench, name, strip, rounds):
    """X left port 7 within the latency bound with its tags removed, and the underruns of
    each round. rounds holds (key, X index, X data, extra). Returns X's latency and the
    underruns, by key."""
    log = bench.log
    out = {rx.data[-24:]: rx for rx in sent_frames(log, X_PORT)}
    latency = {}
    for key, index, data, _ in rounds:
        arrival = log.completed(X_SOURCE, index)
        rx = out.get(data[-24:])
        if arrival is None or rx is None:
            bench.problems.append(f"{key}: X not delivered")
            continue
        if len(rx.data) != X_SIZE - STRIPS[strip][2]:
            bench.problems.append(f"{key}: X left with {len(rx.data)} bytes, not "
                                  f"{X_SIZE - STRIPS[strip][2]}")
        latency[key] = rx.first - arrival.last
        if latency[key] > LATENCY_LIMIT:
            bench.problems.append(Miss("latency", f"{key}: X left port {X_PORT} "
                                       f"{latency[key]} cycles after its last byte in, limit "
                                       f"{LATENCY_LIMIT}"))
    starts = [(log.completed(X_SOURCE, index).first if log.completed(X_SOURCE, index) else 0,
               key) for key, index, _, _ in rounds]
    by_round = gap_rounds(log, starts)
    found = gaps(log)
    figure(f"{name}_x_latency_max", max(latency.values(), default=-1), "cycles")
    figure(f"{name}_x_latency_min", min(latency.values(), default=-1), "cycles")
    figure(f"{name}_gap_max", max(found.values(), default=0), "cycles")
    figure(f"{name}_gap_ports", sorted(found), "ports")
    figure(f"{name}_gap_rounds", sorted(by_round), "rounds")
    for key, runs in sorted(by_round.items()):
        figure(f"{name}_gap_at_{key}", runs, "port,cycles")
    return latency, by_round


def tail(size, pacing):
    """Cycles from a frame's first beat slot on a free ingress line to its last beat."""
    if pacing == "mac":
        return last_beat_cycle([], size, pacing)
    return BEATS[size]


# Nine GOOSE frames end one a cycle from the offset on, against X's last beat, so their
# start reads meet X's word reads at some offset. The pacing sets the ingress MACs.
MEET_RUNS = ([pytest.param(strip, ready, "full", id=f"{strip}-{ready}")
              for ready in ("line", "on") for strip in STRIPS]
             + [pytest.param(strip, ready, "mac", id=f"{strip}-{ready}-mac")
                for ready in ("line", "on") for strip in STRIPS])


@pytest.mark.parametrize("strip,others_ready,pacing", MEET_RUNS)
def test_start_reads_meet_word_one(bench, strip, others_ready, pacing):
    setup(bench, strip, others_ready, pacing)
    rounds = []
    for number, offset in enumerate(ARRIVAL_OFFSETS):
        index, data = queue_x(bench, strip, number)
        bench.wait(offset + tail(X_SIZE, pacing) - tail(OTHER_SIZE, pacing))
        others = []
        for source, dest in OTHERS.items():
            others.append(len(bench.stim.frames[source]))
            bench.tx(source, goose_like(OTHER_SIZE, source, number, 0xC20), 1 << dest)
            bench.wait(1)
        rounds.append((offset, index, data, others))
        bench.sync()
        bench.drain(150)
    bench.settle()
    bench.run(keep_errors=True)
    bench.check_pacing(pacing)

    # The nine frames end one a cycle from the offset on
    log = bench.log
    for offset, index, _, others in rounds:
        arrival = log.completed(X_SOURCE, index)
        ends = [log.completed(source, other) for source, other in zip(OTHERS, others)]
        if arrival is None or None in ends:
            bench.problems.append(f"offset {offset}: a frame was not taken in")
            continue
        found = [end.last - arrival.last for end in ends]
        if found != list(range(offset, offset + len(OTHERS))):
            bench.problems.append(f"offset {offset}: last beats at {found} against X")
    name = f"start_reads_{strip}_{others_ready}" + ("" if pacing == "full" else f"_{pacing}")
    x_checks(bench, name, strip, rounds)

    # First beats of the nine against X's first beat out, to show where the reads met
    tails = Tails(log)
    spans = []
    for offset, _, data, others in rounds:
        found = [tails.get(dest, bench.stim.frame(source, other).data)
                 for (source, dest), other in zip(OTHERS.items(), others)]
        x_out = tails.get(X_PORT, data)
        if x_out and None not in found:
            firsts = [rx.first - x_out.first for rx in found]
            spans.append((offset, min(firsts), max(firsts)))
    figure(f"{name}_others_out_minus_x_out", spans, "offset,min,max")
    bench.finish()


# Each other port holds an SV frame paused on priority 5, and all nine are released in one
# cycle, swept over port 7's pick of X. The sweep follows X's last beat at each pacing.

@pytest.mark.parametrize("strip,others_ready,pacing", MEET_RUNS)
def test_start_reads_pause_release(bench, strip, others_ready, pacing):
    setup(bench, strip, others_ready, pacing)
    paused = sorted(OTHERS.values())
    rounds = []
    later = tail(X_SIZE, pacing) - tail(X_SIZE, "full")
    for number, delay in enumerate(RELEASE_DELAYS):
        bench.pause_together([(port, 1 << SV_PRIO) for port in paused])
        for source, dest in OTHERS.items():
            bench.tx(source, frames.plain(OTHER_SIZE, source, number, tag=0xC30,
                                          da=frames.SV_DA, ethertype=frames.ETYPE_SV), 1 << dest)
        bench.sync()
        bench.wait(100)
        index, data = queue_x(bench, strip, number)
        bench.pause_later([(port, 0) for port in paused], delay + later)
        rounds.append((delay, index, data, None))
        bench.sync()
        bench.drain(150)
    bench.settle()
    bench.run(keep_errors=True)
    bench.check_pacing(pacing)

    # Release against X's last beat in and its first beat out, all nine in one cycle
    log = bench.log
    name = f"start_reads_release_{strip}_{others_ready}" + ("" if pacing == "full" else
                                                            f"_{pacing}")
    latency, by_round = x_checks(bench, name, strip, rounds)
    out = {rx.data[-24:]: rx for rx in sent_frames(log, X_PORT)}
    releases = sorted({cycle for cycle, port, mask in log.pause_state
                       if port in paused and not mask})
    against_out = []
    for delay, index, data, _ in rounds:
        arrival = log.completed(X_SOURCE, index)
        rx = out.get(data[-24:])
        if arrival is None or rx is None:
            continue
        after = [cycle for cycle in releases if cycle > arrival.first - 100]
        fell = {port: cycle for cycle, port, mask in log.pause_state
                if port in paused and not mask and after and cycle == after[0]}
        if not after or len(fell) != len(paused):
            bench.problems.append(f"delay {delay}: release not in one cycle on all nine ports")
            continue
        against_out.append(after[0] - rx.first)
        if delay in by_round:
            figure(f"{name}_gap_at_{delay}_release",
                   (after[0] - arrival.last, after[0] - rx.first), "after X in,after X out")
    figure(f"{name}_release_minus_x_out",
           f"{min(against_out, default=0)}..{max(against_out, default=0)}", "cycles")
    if latency:
        figure(f"{name}_rounds", len(latency), "rounds")
    bench.finish()
