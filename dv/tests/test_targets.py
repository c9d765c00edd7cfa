# Measured targets: line rate, oversubscription with lossless bursts, lossless latency

import random
from collections import defaultdict

import pytest

import frames
import kf_regmap as rm
import kftm_sim as sim
from conftest import PACINGS, Miss

CTRL = rm.RX_EN | rm.TX_EN | rm.TRUST
CYCLE_NS = 12.5
WIRE_OVERHEAD = 24
LATENCY_LIMIT = 40
MAX_EGRESS_BYTES = 1524 + 10
NEVER = 1 << 62
# Offset in the port register block
PAUSE_REQ = 0x28


def figure(name, value, unit):
    print(f"figure: {name} {value} {unit}")


def cells(size):
    return -(-size // rm.CELL_BYTES)


def sent_frames(log, port, after=-1, before=NEVER):
    return [rx for rx in log.rx if rx.port == port and not rx.abort and after < rx.first < before]


def pause_changes(log, port):
    return [(cycle, mask) for cycle, which, mask in log.pause if which == port]


def goose_like(size, port, index, tag):
    """A frame of any stream size that classifies as GOOSE."""
    return frames.plain(size, port, index, tag=tag, da=frames.GOOSE_DA,
                        ethertype=frames.ETYPE_GOOSE)


def check_subsequence(sent, seen):
    """Frames seen are a subsequence of frames sent, byte for byte."""
    position = 0
    for data in seen:
        while position < len(sent) and sent[position] != data:
            position += 1
        if position == len(sent):
            return False
        position += 1
    return True


# Target 1: all ports at line rate, every size, no egress oversubscribed

SWEEP_CHUNKS = 4


def sweep_rounds():
    """Every stream size as (size, tagged): 60 to 1,518 untagged and 64 to 1,522 tagged."""
    untagged = [(size, False) for size in range(60, 1519)]
    tagged = [(size, True) for size in range(64, 1523)]
    return untagged + tagged


def line_rate_checks(bench, count):
    log = bench.log
    problems = []
    starts = {record.port: record.first for record in log.txq if record.index == 0}
    if len(set(starts.values())) != 1 or len(starts) != rm.NUM_PORTS:
        problems.append(f"ports did not start in one cycle: {starts}")
    stalls = {port: cycles for port, cycles in log.stall.items() if cycles}
    if len(log.stall) != rm.NUM_PORTS:
        problems.append(f"stall lines for {len(log.stall)} ports")
    if stalls:
        problems.append(Miss("stall", f"ingress stalled at line rate: {stalls}"))
    delivered = sum(len(sent_frames(log, port)) for port in range(rm.NUM_PORTS))
    if delivered != count:
        problems.append(f"{delivered} frames delivered of {count}")
    expected = sum(len(frames_out) for frames_out in bench.model.expected().values())
    if expected != count:
        problems.append(f"model delivers {expected} of {count}")
    return problems, delivered


def ingress_rates(stim, log, runs):
    """Lowest and highest ingress rate in Gb/s over runs of back-to-back frames, given as
    index ranges per port, counting preamble, FCS and gap as the MAC does."""
    first = {(record.port, record.index): record.first for record in log.txq}
    rates = []
    for port, indices in runs:
        indices = list(indices)
        if len(indices) < 2 or any((port, index) not in first for index in indices):
            continue
        span = first[(port, indices[-1])] - first[(port, indices[0])]
        bits = sum(8 * (len(stim.frame(port, index).data) + WIRE_OVERHEAD)
                   for index in indices[:-1])
        rates.append(bits / (span * CYCLE_NS))
    return min(rates, default=0.0), max(rates, default=0.0)


def rate_problems(low, high):
    text = f"ingress ran at {low:.4f} to {high:.4f} Gb/s, not at line rate"
    if high > 1.001:
        return [text]
    if low < 0.999:
        return [Miss("stall", text)]
    return []


@pytest.mark.parametrize("chunk", range(SWEEP_CHUNKS))
def test_line_rate_sweep(bench, chunk):
    # Every port sends the same size in each round, so the ports stay in step and each
    # round is a permutation of sources onto destinations.
    rng = random.Random(1000 + chunk)
    rounds = sweep_rounds()[chunk::SWEEP_CHUNKS]
    bench.cfg(rm.HOLDOFF, 0)
    bench.wait(400)
    count = 0
    for number, (size, tagged) in enumerate(rounds):
        shift = 1 + number % (rm.NUM_PORTS - 1)
        for port in range(rm.NUM_PORTS):
            vlan = (rng.randrange(8), rng.randrange(1, 4095)) if tagged else None
            data = frames.plain(size, port, number, tag=0x100 + chunk, vlan=vlan)
            bench.tx(port, data, 1 << (port + shift) % rm.NUM_PORTS)
            count += 1
    bench.settle()
    bench.run()
    problems, delivered = line_rate_checks(bench, count)
    low, high = ingress_rates(bench.stim, bench.log,
                              [(port, range(len(rounds))) for port in range(rm.NUM_PORTS)])
    problems += rate_problems(low, high)
    figure(f"line_rate_sweep{chunk}_frames", delivered, "frames")
    figure(f"line_rate_sweep{chunk}_sizes", len(rounds), "sizes")
    figure(f"line_rate_sweep{chunk}_stall_max", max(bench.log.stall.values(), default=-1), "cycles")
    figure(f"line_rate_sweep{chunk}_ingress_rate_min", f"{low:.4f}", "Gb/s")
    bench.problems.extend(problems)
    bench.finish()


@pytest.mark.parametrize("seed", [1, 2])
def test_line_rate_random_mix(bench, seed):
    # One permutation per segment holds while sizes differ, so each egress has one source.
    rng = random.Random(1100 + seed)
    bench.cfg(rm.HOLDOFF, 0)
    bench.wait(400)
    count = 0
    per_segment = 10
    for shift in range(1, rm.NUM_PORTS):
        for index in range(per_segment):
            for port in range(rm.NUM_PORTS):
                tagged = rng.random() < 0.4
                size = rng.randint(64, 1522) if tagged else rng.randint(60, 1518)
                vlan = (rng.randrange(8), rng.randrange(1, 4095)) if tagged else None
                number = shift * per_segment + index
                data = frames.plain(size, port, number, tag=0x110 + seed, vlan=vlan)
                bench.tx(port, data, 1 << (port + shift) % rm.NUM_PORTS)
                count += 1
        bench.sync()
        bench.drain(300)
    bench.settle()
    bench.run()
    problems, delivered = line_rate_checks(bench, count)
    segments = [(port, range(start, start + per_segment)) for port in range(rm.NUM_PORTS)
                for start in range(0, count // rm.NUM_PORTS, per_segment)]
    low, high = ingress_rates(bench.stim, bench.log, segments)
    problems += rate_problems(low, high)
    figure(f"line_rate_mix{seed}_frames", delivered, "frames")
    figure(f"line_rate_mix{seed}_ingress_rate_min", f"{low:.4f}", "Gb/s")
    figure(f"line_rate_mix{seed}_stall_max", max(bench.log.stall.values(), default=-1), "cycles")
    bench.problems.extend(problems)
    bench.finish()


# Target 2: one egress oversubscribed 9 to 1, lossless bursts from edge and ring ports

# Bursts up to the budget: HEAD_PAIR for a pausing pair, the class's guaranteed pool for a
# ring port, both at their reset values
RESETS = {addr: field.reset for addr, field in rm.global_registers().items()}
GOOSE_SIZE = 300
EDGE_BURST = RESETS[rm.HEAD_PAIR] // cells(GOOSE_SIZE)
RING_BURST = RESETS[rm.GUAR_SIZE + 4 * 6] // cells(GOOSE_SIZE)


@pytest.mark.parametrize("shared", [RESETS[rm.SHARED_SIZE], 120])
def test_oversubscribed_lossless_bursts(shared):
    """Nine ports flood port 3 with best effort at line rate while port 3 sends at about
    1 Gb/s. Edge ports 0 to 2 (pause enabled) and ring port 8 add GOOSE bursts within their
    budgets while the partner of port 3 pauses priority 6, so the bursts pile up. The small
    shared pool pushes the edge bursts into headroom."""
    rng = random.Random(2000)
    egress = 3
    edge_lossless = (0, 1, 2)
    ring = 8
    sources = [port for port in range(rm.NUM_PORTS) if port != egress]

    stim = sim.Stim()
    stim.cfg(rm.SHARED_SIZE, shared)
    stim.cfg(rm.ALPHA, 6)
    for port in range(rm.NUM_EDGE):
        stim.cfg(rm.port_reg(port, rm.PORT_CTRL), CTRL | rm.PAUSE_EN)
    for port in sources:
        stim.cfg(rm.port_reg(port, rm.DEFAULT), 1 | (port % 4) << 12)
    stim.ready(egress, "rand", 39)
    stim.pause(egress, 0x40)
    stim.wait(400)

    best_effort = defaultdict(list)
    lossless = defaultdict(list)
    for port in sources:
        for number in range(40):
            if number == 20 and (port in edge_lossless or port == ring):
                burst = EDGE_BURST if port != ring else RING_BURST
                for index in range(burst):
                    data = frames.goose(GOOSE_SIZE, port, index)
                    stim.tx(port, data, 1 << egress)
                    lossless[port].append(data)
            data = frames.plain(rng.randint(60, 1518), port, number, tag=0x200)
            stim.tx(port, data, 1 << egress)
            best_effort[port].append(data)
    stim.sync()
    stim.wait(300)
    for port in edge_lossless + (ring,):
        stim.rd(rm.port_reg(port, PAUSE_REQ))
    stim.rd(rm.STATUS)
    stim.pause(egress, 0x00)
    stim.rd(rm.ID)
    stim.drain(3000)
    for port in range(rm.NUM_PORTS):
        stim.rd(rm.port_reg(port, PAUSE_REQ))
    for port in range(rm.NUM_PORTS):
        for name in ("RX_FRAMES", "DROP_ADMIT", "TX_FRAMES", "TX_DROP", "PAUSE_EVENTS"):
            stim.rd(rm.stat_reg(port, name))
    for cls in range(rm.NUM_CLASSES):
        stim.rd(rm.DROP_CLASS + 4 * cls)
    stim.rd(rm.STATUS)
    stim.end()
    log = sim.run(stim, f"target2_oversubscribed_{shared}", seed=3)

    problems = sim.port_rule_problems(log)
    reads = log.reads()
    held = {record.addr: record.data for record in reads[:5]}
    unpause_cycle = reads[5].cycle
    final = {}
    for record in reads[6:]:
        final.setdefault(record.addr, record.data)
    final_status = reads[-1].data

    # Lossless frames all delivered, in order per source
    seen = [rx.data for rx in sent_frames(log, egress)]
    for port, burst in lossless.items():
        got = [data for data in seen if data in set(burst)]
        if got != burst:
            problems.append(f"GOOSE from port {port}: {len(got)} of {len(burst)} delivered or out "
                            f"of order")
    for port, sent in best_effort.items():
        got = [data for data in seen if data in set(sent)]
        if not check_subsequence(sent, got):
            problems.append(f"best effort from port {port} corrupted or out of order")
    groups = list(lossless.values()) + list(best_effort.values())
    known = {data for group in groups for data in group}
    strangers = [data for data in seen if data not in known]
    if strangers:
        problems.append(f"{len(strangers)} frames on port {egress} that were never sent")

    # Counters add up
    def counter(port, name):
        return final[rm.stat_reg(port, name)]

    drop_class = [final[rm.DROP_CLASS + 4 * cls] for cls in range(rm.NUM_CLASSES)]
    drop_admit = sum(counter(port, "DROP_ADMIT") for port in sources)
    offered = sum(len(best_effort[port]) + len(lossless[port]) for port in sources)
    if drop_class[5] or drop_class[6]:
        problems.append(f"lossless classes dropped: DROP_CLASS {drop_class}")
    if sum(drop_class) != drop_admit:
        problems.append(f"DROP_CLASS sum {sum(drop_class)} against DROP_ADMIT sum {drop_admit}")
    for port in sources:
        want = len(best_effort[port]) + len(lossless[port])
        if counter(port, "RX_FRAMES") != want:
            problems.append(f"RX_FRAMES[{port}] {counter(port, 'RX_FRAMES')}, sent {want}")
    if counter(egress, "TX_FRAMES") != len(seen) or len(seen) != offered - drop_admit:
        problems.append(f"delivered {len(seen)}, TX_FRAMES {counter(egress, 'TX_FRAMES')}, "
                        f"offered {offered} less DROP_ADMIT {drop_admit}")
    if counter(egress, "TX_DROP") > drop_admit:
        problems.append(f"TX_DROP[{egress}] {counter(egress, 'TX_DROP')} above DROP_ADMIT")
    if drop_admit == 0:
        problems.append("no best-effort drop, so port 3 was never oversubscribed")
    if final_status >> 16 & 0xFFF != rm.NUM_CELLS:
        problems.append(f"FREE_CELLS {final_status >> 16 & 0xFFF} after the drain")

    # Pause requested by the edge pairs while the bursts are held, never by the ring port
    for port in edge_lossless:
        if held[rm.port_reg(port, PAUSE_REQ)] != 0x40:
            problems.append(f"PAUSE_REQ[{port}] {held[rm.port_reg(port, PAUSE_REQ)]:02x} "
                            f"while its burst is held")
        if final[rm.port_reg(port, PAUSE_REQ)] != 0:
            problems.append(f"PAUSE_REQ[{port}] still set after the drain")
        if counter(port, "PAUSE_EVENTS") != 1:
            problems.append(f"PAUSE_EVENTS[{port}] {counter(port, 'PAUSE_EVENTS')}")
        changes = pause_changes(log, port)
        if [mask for _, mask in changes] != [0x40, 0x00]:
            problems.append(f"port {port} pause changes {changes}")
            continue
        on, off = changes[0][0], changes[1][0]
        burst = lossless[port]
        arrivals = sorted(record.first for record in log.txq
                          if record.port == port and 20 <= record.index < 20 + len(burst))
        if on < arrivals[0]:
            problems.append(f"port {port} paused at {on} before its burst began at {arrivals[0]}")
        departures = {rx.data: rx for rx in sent_frames(log, egress)}
        if any(data not in departures for data in burst):
            continue
        left = [cells(len(data)) for data in burst if departures[data].first > off]
        if off < unpause_cycle or sum(left) >= 16:
            problems.append(f"port {port} released at {off} with {sum(left)} cells still queued")
        last_out = max(departures[data].last for data in burst)
        if off > last_out + 64:
            problems.append(f"port {port} released at {off}, {off - last_out} cycles after its "
                            f"last GOOSE left")
        figure(f"target2_shared{shared}_port{port}_pause_asserted", off - on, "cycles")
    for port in [ring] + [port for port in sources if port not in edge_lossless]:
        if pause_changes(log, port):
            problems.append(f"port {port} requested pause: {pause_changes(log, port)}")
    if held[rm.port_reg(ring, PAUSE_REQ)] != 0:
        problems.append("ring port 8 shows a pause request")

    figure(f"target2_shared{shared}_lossless_dropped", drop_class[5] + drop_class[6], "frames")
    figure(f"target2_shared{shared}_lossless_delivered",
           sum(len(burst) for burst in lossless.values()), "frames")
    lossless_count = sum(map(len, lossless.values()))
    best_effort_count = sum(map(len, best_effort.values()))
    figure(f"target2_shared{shared}_best_effort_delivered",
           f"{100.0 * (len(seen) - lossless_count) / best_effort_count:.1f}", "%")
    figure(f"target2_shared{shared}_free_cells_held", held[rm.STATUS] >> 16 & 0xFFF, "cells")
    assert not problems, "\n".join(problems)


# Target 4: lossless latency

MODES = {"off": rm.MODE_OFF, "prp": rm.MODE_PRP, "hsr": rm.MODE_HSR}


def pacing_name(name, pacing, usual="line"):
    return name if pacing == usual else f"{name}_{pacing}"


# The pacing sets only the ingress MACs
@pytest.mark.parametrize("pacing", ["full", "mac"])
@pytest.mark.parametrize("mode", MODES)
def test_idle_port_latency(bench, mode, pacing):
    # Port 2 inserts a VLAN tag and port 9 a redundancy header or trailer on the way out
    bench.cfg(rm.RED_CTRL, MODES[mode])
    bench.cfg(rm.HOLDOFF, 0)
    bench.port_cfg(2, rm.PORT_CTRL, CTRL | rm.VLAN_TAG << rm.VLAN_SHIFT)
    bench.pace_all(PACINGS[pacing][0])
    bench.wait(400)
    cases = []
    sizes = (60, 64, 127, 128, 129, 300, 1000, 1518)
    for number, size in enumerate(sizes):
        for source, port in ((0, 5), (7, 2), (8, 3), (4, 9)):
            index = len(bench.stim.frames[source])
            data = goose_like(size, source, number, 0x300)
            bench.tx(source, data, 1 << port)
            cases.append((source, index, port, data))
            bench.sync()
            bench.drain(100)
    bench.settle()
    bench.run()
    bench.check_pacing(pacing)
    # One frame at a time, so the k-th frame out of a port belongs to its k-th case
    latencies = []
    seen = defaultdict(int)
    for source, index, port, data in cases:
        arrival = bench.log.completed(source, index)
        out = sent_frames(bench.log, port)
        position = seen[port]
        seen[port] += 1
        if arrival is None or position >= len(out):
            bench.problems.append(f"GOOSE {source}->{port} of {len(data)} B not delivered")
            continue
        latency = out[position].first - arrival.last
        latencies.append(latency)
        if latency > LATENCY_LIMIT:
            bench.problems.append(Miss("latency", f"GOOSE {source}->{port} of {len(data)} B: "
                                                  f"latency {latency}"))
    name = pacing_name(f"target4_idle_latency_{mode}", pacing, "full")
    figure(f"{name}_max", max(latencies, default=-1), "cycles")
    figure(f"{name}_min", min(latencies, default=-1), "cycles")
    bench.finish()


@pytest.mark.parametrize("pacing", ["line", "mac"])
@pytest.mark.parametrize("size", [64, 300, 1518])
def test_worst_case_latency(bench, size, pacing):
    # An HSR GOOSE from interlink A to nine idle ports ends in the same cycle as a
    # best-effort frame to the edge ports on every other port. 1 Gb/s pacing keeps the
    # ten ports in step, since full rate may stall some of them.
    bench.cfg(rm.RED_CTRL, rm.MODE_HSR)
    bench.cfg(rm.HOLDOFF, 0)
    bench.pace_all(PACINGS[pacing][0])
    bench.wait(400)
    rounds = 4
    destinations = list(range(rm.NUM_EDGE)) + [9]
    for round_number in range(rounds):
        inner = goose_like(size - 6, 8, round_number, 0x410)
        bench.tx(8, frames.with_hsr(inner, 0x100 + round_number, 0xA), 0x3FF)
        for port in destinations:
            bench.tx(port, frames.plain(size, port, round_number, tag=0x400 + size), 0x0FF)
        bench.sync()
        bench.drain(500)
    bench.settle()
    bench.run()
    bench.check_pacing(pacing)

    log = bench.log
    records = bench.model.expected_records()
    worst = -1
    for round_number in range(rounds):
        arrival = log.completed(8, round_number)
        ends = {record.port: record.last for record in log.txq
                if record.index == round_number and record.port != 8}
        if arrival is None or set(ends.values()) != {arrival.last} or len(ends) != 9:
            bench.problems.append(f"round {round_number}: last beats not in one cycle: "
                                  f"{arrival} {ends}")
            continue
        for port in destinations:
            want = [record.data for record in records[port] if record.src == 8]
            if len(want) != rounds:
                bench.problems.append(f"model sends {len(want)} ring frames to port {port}")
                continue
            departures = [rx for rx in sent_frames(log, port) if rx.data == want[round_number]]
            if len(departures) != 1:
                bench.problems.append(f"round {round_number}: port {port} sent the GOOSE "
                                      f"{len(departures)} times")
                continue
            latency = departures[0].first - arrival.last
            worst = max(worst, latency)
            if latency > LATENCY_LIMIT:
                bench.problems.append(Miss("latency", f"round {round_number}: port {port} "
                                                      f"latency {latency} cycles"))
    figure(pacing_name(f"target4_worst_case_latency_{size}", pacing), worst, "cycles")
    bench.finish()


@pytest.mark.parametrize("pacing", ["line", "mac"])
def test_busy_port_latency(bench, pacing):
    # Ports 0 and 1 keep port 5 busy with maximum-size frames while GOOSE frames from
    # port 2 arrive at different points of the frame in progress. The pacing sets only
    # port 2.
    port = 5
    bench.pace(0, "full")
    bench.pace(1, "full")
    bench.pace(2, PACINGS[pacing][0])
    bench.wait(400)
    for number in range(22):
        for source in (0, 1):
            bench.tx(source, frames.plain(1524, source, number, tag=0x500), 1 << port)
    bench.wait(1500)
    cases = []
    for number in range(10):
        data = goose_like(100 + 37 * number, 2, number, 0x510)
        cases.append((len(bench.stim.frames[2]), data))
        bench.tx(2, data, 1 << port)
        bench.wait(311 + 53 * number)
    bench.settle()
    bench.run()
    bench.check_pacing(pacing, ports=(2,))

    log = bench.log
    waits = []
    lossless = {data for _, data in cases}
    limit = LATENCY_LIMIT + -(-MAX_EGRESS_BYTES // 4) + 2
    out = sent_frames(log, port)
    for index, data in cases:
        arrival = log.completed(2, index)
        departure = [rx for rx in out if rx.data == data]
        if arrival is None or len(departure) != 1:
            bench.problems.append(f"GOOSE {index} not delivered once")
            continue
        wait = departure[0].first - arrival.last
        waits.append(wait)

        # Earlier GOOSE frames still queued go first, so their time is added to the bound
        between = [rx for rx in out if arrival.last < rx.last and rx.first < departure[0].first]
        earlier = sum(rx.last - rx.first + 1 for rx in between if rx.data in lossless)
        ahead = [rx for rx in between if rx.data not in lossless
                 and rx.first > arrival.last + LATENCY_LIMIT]
        busy = [rx for rx in out if rx.first <= arrival.last <= rx.last]
        if not busy:
            bench.problems.append(f"GOOSE {index}: port {port} was idle when it arrived")
        if ahead or wait > limit + earlier:
            bench.problems.append(Miss("latency", f"GOOSE {index}: in at {arrival.last}, out at "
                                       f"{departure[0].first}, best-effort frames started "
                                       f"ahead of it at {[rx.first for rx in ahead]}"))
    figure(pacing_name("target4_busy_wait_max", pacing), max(waits, default=-1), "cycles")
    figure("target4_busy_wait_limit", limit, "cycles")
    bench.finish()


# Target 4 against the picks of busy ports, egress MACs at 1 Gb/s

def line_cycles(size):
    """Cycles that a stream frame of size bytes takes on a 1 Gb/s line, with preamble,
    FCS and gap."""
    return -(-(size + WIRE_OVERHEAD) * 16 // 25)


BUSY_LINE_LIMIT = LATENCY_LIMIT + line_cycles(MAX_EGRESS_BYTES)
ELIGIBLE_LIMIT = 31
COLLISION_SIZE = 65
COLLISION_PERIOD = line_cycles(COLLISION_SIZE)
COLLISION_BUSY = range(2, rm.NUM_PORTS)
COLLISION_BACKLOG = 6
# The ten frames are queued COLLISION_START plus the offset cycles after the busy ports
# start. The offsets span one whole pick period, so some round meets the picks whatever the
# internal timing.
COLLISION_START = 94
COLLISION_OFFSETS = range(-(COLLISION_PERIOD // 2), COLLISION_PERIOD - COLLISION_PERIOD // 2)


def collision_destinations(source):
    """Egress port of each of the ten lossless frames: the one from source goes to port 1,
    the others to ports 0 and 2 to 9, none back to its own port."""
    others = [port for port in range(rm.NUM_PORTS) if port != source]
    targets = [port for port in range(rm.NUM_PORTS) if port != 1]
    for shift in range(len(targets)):
        turned = targets[shift:] + targets[:shift]
        if all(port != target for port, target in zip(others, turned)):
            return {source: 1, **dict(zip(others, turned))}
    raise AssertionError(f"no destinations for source {source}")


def pick_window(rx):
    """A cycle no later than the one in which a port can first take its next frame while a
    1 Gb/s egress MAC takes rx, which is the cycle after the beat that leaves 8 bytes or
    fewer. The beats after that one pass at the line, 2.56 cycles each, so that beat comes
    at most their line time before the last."""
    size = len(rx.data)
    after = -(-size // 4) - -(-(size - 8) // 4)
    return rx.last - -(-after * 64 // 25) + 1


def first_cell_banks(bench):
    """Bank of the first cell of every frame taken by an ingress port, from the allocation
    rule: port p takes its first cell after reset from bank p mod 2 and every later cell
    from the other bank. Neither bank runs empty in these tests, so no cell comes from the
    other bank by the fallback. Valid only when every frame took all its cells."""
    taken = defaultdict(int)
    banks = {}
    for record in sorted(bench.log.txq, key=lambda record: (record.port, record.first)):
        banks[(record.port, record.index)] = (record.port + taken[record.port]) % 2
        taken[record.port] += cells(len(bench.stim.frame(record.port, record.index).data))
    return banks


def collision_backlog(size):
    """Backlog frames of each busy port, enough that the busy ports still send when GOOSE
    frames of size bytes are in at 1 Gb/s. The count is even, so in each collision round
    every port moves on by the cells of its GOOSE frame alone."""
    extra = line_cycles(size) - line_cycles(COLLISION_SIZE)
    return COLLISION_BACKLOG + 2 * -(-extra // (2 * COLLISION_PERIOD))


def steer_banks(bench, feeders, first_bank, tag, backlog=COLLISION_BACKLOG):
    """Send one single-cell frame from every port whose next GOOSE frame would otherwise
    start in the other bank, counting the cells of the frames queued on the port so far and
    a feeder's backlog of the first collision round. Valid only while every queued frame
    takes all its cells. In the collision rounds every port takes the same number of cells
    beside an even backlog, so afterwards all ten GOOSE frames of a round start in one bank,
    which alternates when the GOOSE frames have an odd number of cells."""
    backlog_cells = backlog * cells(COLLISION_SIZE)
    for port in range(rm.NUM_PORTS):
        queued = bench.stim.frames[port]
        before = sum(cells(len(frame.data)) for frame in queued)
        if port in feeders.values():
            before += backlog_cells
        if (port + before) % 2 != first_bank:
            data = frames.plain(COLLISION_SIZE, port, len(queued), tag=tag)
            bench.tx(port, data, 1 << (2 if port == 0 else 0))


def pick_collision(bench, source, first_bank=None, pacing="line", size=COLLISION_SIZE):
    # Ten GOOSE frames of size bytes end in one cycle, the one from source to idle port 1.
    # Ports 2 to 9 drain a best-effort backlog of 65-byte frames at the line, started in one
    # cycle, so they pick their next frames together. Each round moves the GOOSE frames by
    # one cycle against those picks. With first_bank set, frames sent ahead of the rounds
    # put the first cells of all ten GOOSE frames of a round in one bank. The pacing sets
    # only the ingress MACs.
    destinations = collision_destinations(source)
    feeders = {port: (port + 1) % rm.NUM_PORTS for port in COLLISION_BUSY}
    backlog_frames = collision_backlog(size)
    rounds = []
    bench.pace_all(PACINGS[pacing][0])
    if first_bank is not None:
        steer_banks(bench, feeders, first_bank, 0x6C0 + source, backlog_frames)
        bench.sync()
    bench.wait(400)
    for number, offset in enumerate(COLLISION_OFFSETS):
        for port in COLLISION_BUSY:
            bench.stim.ready(port, "off")
        backlog = {}
        for index in range(backlog_frames):
            for port, feeder in feeders.items():
                data = frames.plain(COLLISION_SIZE, feeder, number * backlog_frames + index,
                                    tag=0x600 + source)
                bench.tx(feeder, data, 1 << port)
                backlog[data] = (port, index)

        # Backlog queued, every ingress line free again
        bench.sync()
        bench.wait(200)
        for port in COLLISION_BUSY:
            bench.stim.ready(port, "line")
        bench.wait(COLLISION_START + offset)
        lossless = {}
        for sender, port in destinations.items():
            index = len(bench.stim.frames[sender])
            data = goose_like(size, sender, number, 0x680 + source)
            bench.tx(sender, data, 1 << port)
            lossless[data] = (sender, index, port)
        rounds.append((offset, backlog, lossless))
        bench.sync()
        bench.drain(100)
    bench.settle()
    bench.run()
    bench.check_pacing(pacing)

    log = bench.log
    out = defaultdict(list)
    for rx in log.rx:
        if not rx.abort:
            out[rx.port].append(rx)
    departure = {rx.data: rx for port in out for rx in out[port]}
    worst = {"idle": (-1, None), "port0": (-1, None), "busy": (-1, None)}
    not_eligible = -1

    # The bank rule holds only if every frame took all its cells
    dropped = {(port, name): count for port in range(rm.NUM_PORTS)
               for name, count in bench.model.counters[port].items()
               if name.startswith("DROP_") and count}
    if dropped:
        bench.problems.append(f"frames dropped, so the first-cell banks are unknown: {dropped}")
    banks = first_cell_banks(bench)
    used = set()

    for number, (offset, backlog, lossless) in enumerate(rounds):
        arrivals = {data: log.completed(sender, index)
                    for data, (sender, index, _) in lossless.items()}
        ends = {record.last for record in arrivals.values() if record is not None}
        if None in arrivals.values() or len(ends) != 1:
            bench.problems.append(f"offset {offset}: GOOSE last beats not in one cycle: {ends}")
            continue
        end = ends.pop()

        # First cells in one bank, or split over both
        round_banks = {banks[(sender, index)] for sender, index, _ in lossless.values()}
        round_bank = None if first_bank is None else (first_bank + number * cells(size)) % 2
        if first_bank is not None and round_banks != {round_bank}:
            bench.problems.append(f"offset {offset}: GOOSE first cells in banks {round_banks}, "
                                  f"not all in bank {round_bank}")
        if first_bank is None and round_banks != {0, 1}:
            bench.problems.append(f"offset {offset}: GOOSE first cells all in bank {round_banks}")
        used |= round_banks

        # Busy ports in step and still busy when the GOOSE frames are in. With one bank the
        # GOOSE writes come first on it and hold back the busy ports' reads, so there the
        # ports are compared only up to the first GOOSE beat.
        begin = min(record.first for record in arrivals.values())
        in_step_until = end if first_bank is None else begin
        starts = defaultdict(set)
        for data, (port, index) in backlog.items():
            if data in departure and departure[data].first <= in_step_until:
                starts[index].add(departure[data].first)
        if any(len(cycles) != 1 for cycles in starts.values()) or len(starts) < 2:
            bench.problems.append(f"offset {offset}: busy ports out of step: {dict(starts)}")
        later = {backlog[data][0] for data in backlog
                 if data in departure and departure[data].first > end}
        if later != set(COLLISION_BUSY):
            bench.problems.append(f"offset {offset}: ports {sorted(set(COLLISION_BUSY) - later)} "
                                  f"had no backlog left when the GOOSE frames were in")

        for data, (sender, _, port) in lossless.items():
            if data not in departure:
                bench.problems.append(f"offset {offset}: GOOSE {sender}->{port} not delivered")
                continue
            latency = departure[data].first - end
            kind = "idle" if port == 1 else "port0" if port == 0 else "busy"
            limit = LATENCY_LIMIT if port in (0, 1) else BUSY_LINE_LIMIT
            if latency > worst[kind][0]:
                worst[kind] = (latency, offset)
            if latency > limit:
                bench.problems.append(Miss("latency", f"offset {offset}: GOOSE {sender}->{port} "
                                           f"in at {end}, out at {departure[data].first}: "
                                           f"{latency} cycles, limit {limit}"))

            # The GOOSE frame is eligible by end + 31, so a busy port whose pick window opens
            # later must take it next
            if kind == "busy":
                sent = sorted((rx for rx in out[port] if rx.first < departure[data].first),
                              key=lambda rx: rx.first)
                for ahead, following in zip(sent, sent[1:]):
                    if pick_window(ahead) > end + ELIGIBLE_LIMIT:
                        not_eligible = max(not_eligible, pick_window(ahead) - end)
                        bench.problems.append(Miss(
                            "latency", f"offset {offset}: GOOSE {sender}->{port} in at {end}, "
                            f"a best-effort frame taken from cycle {pick_window(ahead)} "
                            f"left ahead of it at {following.first}, so it was not eligible "
                            f"{ELIGIBLE_LIMIT} cycles after its last byte in"))
                        break
    goose = {data for _, _, lossless in rounds for data in lossless}
    if any(rx.data not in goose for rx in out[1]):
        bench.problems.append("port 1 sent frames other than the GOOSE frames")

    name = "pick_collision" if first_bank is None else f"pick_collision_one_bank{first_bank}"
    if size != COLLISION_SIZE:
        name += f"_{size}"
    if pacing != "line":
        name += f"_{pacing}"
    for kind, (latency, offset) in worst.items():
        figure(f"target4_{name}_src{source}_{kind}_max", latency, "cycles")
        figure(f"target4_{name}_src{source}_{kind}_max_offset", offset, "cycles")
    figure(f"target4_{name}_src{source}_busy_not_eligible_max", not_eligible, "cycles")
    figure(f"target4_{name}_src{source}_banks_used", sorted(used), "banks")
    bench.finish()


COLLISION_SOURCES = [port for port in range(rm.NUM_PORTS) if port != 1]
COLLISION_PACINGS = ["line", "mac"]


# The order in which the pipeline takes frames ending in one cycle is free, so every source
# takes its turn as the sender of the frame to port 1.
@pytest.mark.parametrize("source", COLLISION_SOURCES)
@pytest.mark.parametrize("pacing", COLLISION_PACINGS)
def test_idle_port_pick_collision(bench, pacing, source):
    # The first cells of the ten GOOSE frames of a round split over both banks
    pick_collision(bench, source, pacing=pacing)


# The bank of the first round is the parameter, so every offset meets both banks
@pytest.mark.parametrize("source", COLLISION_SOURCES)
@pytest.mark.parametrize("first_bank", [0, 1])
@pytest.mark.parametrize("pacing", COLLISION_PACINGS)
def test_idle_port_pick_collision_one_bank(bench, pacing, source, first_bank):
    pick_collision(bench, source, first_bank, pacing)


# Each chunk sweeps the GOOSE arrival over part of the window, in steps of three cycles
PICK_AHEAD_DELAYS = range(700, 1000, 3)
PICK_AHEAD_CHUNKS = 2


# The GOOSE frame's MAC runs at the full rate, or at mac pacing
PICK_AHEAD_RUNS = ([pytest.param(chunk, "full", id=f"{chunk}")
                    for chunk in range(PICK_AHEAD_CHUNKS)]
                   + [pytest.param(chunk, "mac", id=f"{chunk}-mac")
                      for chunk in range(PICK_AHEAD_CHUNKS)])
PICK_AHEAD_GOOSE = 64


@pytest.mark.parametrize("chunk,pacing", PICK_AHEAD_RUNS)
def test_busy_port_pick_ahead(bench, chunk, pacing):
    # Port 1 sends best-effort frame A at the line with frame B of the same size queued
    # behind it. A GOOSE frame for port 1 arrives at a point swept over the end of A, so in
    # some rounds it is queued just after port 1 has picked B with the tail of A still in
    # its FIFO.
    port = 1
    size = 1524
    bench.pace(0, "full")
    bench.pace(2, PACINGS[pacing][0])
    bench.stim.ready(port, "line")
    bench.wait(400)
    rounds = []
    # At mac pacing the GOOSE frame's last beat trails its first beat slot by its preamble,
    # bytes and FCS at the line, not one beat a cycle, so it is queued that much earlier
    lag = 0
    if pacing == "mac":
        lag = -(-(PICK_AHEAD_GOOSE + 12) * 16 // 25) - -(-PICK_AHEAD_GOOSE // 4)
    for number, delay in enumerate(PICK_AHEAD_DELAYS[chunk::PICK_AHEAD_CHUNKS]):
        first = frames.plain(size, 0, 2 * number, tag=0x700 + chunk)
        second = frames.plain(size, 0, 2 * number + 1, tag=0x700 + chunk)
        bench.tx(0, first, 1 << port)
        bench.tx(0, second, 1 << port)
        bench.stim.rxbeat(port, 1)
        bench.wait(delay - lag)
        index = len(bench.stim.frames[2])
        goose = goose_like(PICK_AHEAD_GOOSE, 2, number, 0x780 + chunk)
        bench.tx(2, goose, 1 << port)
        rounds.append((delay, first, second, index, goose))
        bench.sync()
        bench.drain(100)
    bench.settle()
    bench.run()
    bench.check_pacing(pacing, ports=(2,))

    log = bench.log
    departure = {rx.data: rx for rx in sent_frames(log, port)}
    worst = (-1, None, None)
    for number, (delay, first, second, index, goose) in enumerate(rounds):
        arrival = log.completed(2, index)
        queued = log.completed(0, 2 * number + 1)
        if arrival is None or any(data not in departure for data in (first, second, goose)):
            bench.problems.append(f"delay {delay}: a frame was not delivered")
            continue
        if not departure[first].first <= arrival.last <= departure[second].last:
            bench.problems.append(f"delay {delay}: port {port} was idle when the GOOSE was in")
        if queued.last >= arrival.last:
            bench.problems.append(f"delay {delay}: B was not queued when the GOOSE was in")
        latency = departure[goose].first - arrival.last
        behind = "A and B" if departure[goose].first > departure[second].first else \
            "A" if departure[goose].first > departure[first].first else "nothing"
        if latency > worst[0]:
            worst = (latency, delay, behind)
        if latency > BUSY_LINE_LIMIT:
            bench.problems.append(Miss("latency", f"delay {delay}: GOOSE in at {arrival.last}, "
                                       f"A out {departure[first].first} to "
                                       f"{departure[first].last}, B out "
                                       f"{departure[second].first} to {departure[second].last}, "
                                       f"GOOSE out at {departure[goose].first}: {latency} "
                                       f"cycles, limit {BUSY_LINE_LIMIT}"))
    name = pacing_name(f"target4_pick_ahead{chunk}", pacing, "full")
    figure(f"{name}_wait_max", worst[0], "cycles")
    figure(f"{name}_wait_max_delay", worst[1], "cycles")
    figure(f"{name}_wait_max_behind", worst[2], "ahead")
    figure("target4_pick_ahead_limit", BUSY_LINE_LIMIT, "cycles")
    bench.finish()
