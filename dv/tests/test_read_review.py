# Egress read priority corners at the top level

import re
from collections import defaultdict

import pytest

import frames
import kf_regmap as rm
from conftest import PACINGS, Miss
from test_latency_random import MAX_UNTAGGED
from test_targets import (BUSY_LINE_LIMIT, CTRL, LATENCY_LIMIT, cells, figure, first_cell_banks,
                          goose_like, line_cycles)

BEAT_BYTES = 4
BYTE_SUBCYCLES = 16
SUBCYCLES = 25
BACKLOG_FRAMES = 6
TAIL_BYTES = 24
UNDERRUN = re.compile(r"egress port (\d+) underrun at 1 Gb/s: tvalid low for (\d+) cycles")


def gaps(log):
    """Longest underrun of every 1 Gb/s egress port that had one."""
    worst = defaultdict(int)
    for error in log.errors:
        match = UNDERRUN.search(error)
        if match:
            port, cycles = int(match.group(1)), int(match.group(2))
            worst[port] = max(worst[port], cycles)
    return dict(worst)


def departures(log):
    return {rx.data: rx for rx in log.rx if not rx.abort}


class Tails:
    """Frames sent, found by egress port and the last bytes of the frame, which no edit in
    these tests changes."""

    def __init__(self, log):
        self.found = {(rx.port, rx.data[-TAIL_BYTES:]): rx for rx in log.rx if not rx.abort}

    def get(self, port, data):
        return self.found.get((port, data[-TAIL_BYTES:]))


def sweep(period, step=1):
    return range(-(period // 2), period - period // 2, step)


class Sender:
    """Ingress frames with the first-cell bank of each known from the allocation rule: port
    p takes its first cell after reset from bank p mod 2 and every later cell from the other
    bank. Neither bank runs empty in these tests."""

    def __init__(self, bench):
        self.bench = bench
        self.taken = [0] * rm.NUM_PORTS

    def bank(self, port):
        return (port + self.taken[port]) % 2

    def tx(self, port, data, dest):
        index = len(self.bench.stim.frames[port])
        self.bench.tx(port, data, dest)
        self.taken[port] += cells(len(data))
        return index

    def steer(self, ports, bank, tag, sink):
        """A single-cell frame to sink from every port whose next frame would start in the
        other bank."""
        for port in ports:
            if self.bank(port) != bank:
                dest = sink if port != sink else (sink + 1) % rm.NUM_PORTS
                self.tx(port, frames.plain(65, port, self.taken[port], tag=tag), 1 << dest)


# Lock-step collisions. Busy 1 Gb/s ports drain a best-effort backlog started in one cycle,
# so they pick their next frames together, and each round moves the lossless frames by one
# offset against those picks. Every egress MAC runs at 1 Gb/s.

def collision_run(bench, sender, name, busy, backlog_size, offsets, start, queue_round,
                  held_round=None, pacing="line"):
    """queue_round(number, delay) queues the round's traffic once the busy ports start and
    returns its lossless frames as (ingress port, index, data, egress port). held_round
    queues and returns frames of the round before they start. pacing is that of line_setup."""
    if pacing != "line":
        name += f"_{pacing}"
    feeders = {port: (port + 1) % rm.NUM_PORTS for port in busy}
    bench.wait(400)
    rounds = []
    for number, offset in enumerate(offsets):
        for port in busy:
            bench.stim.ready(port, "off")
        backlog = {}
        for index in range(BACKLOG_FRAMES):
            for port, feeder in feeders.items():
                data = frames.plain(backlog_size, feeder, number * BACKLOG_FRAMES + index,
                                    tag=0xB00)
                sender.tx(feeder, data, 1 << port)
                backlog[data] = port
        bench.sync()
        held = held_round(number) if held_round else []
        bench.sync()
        bench.wait(200)
        for port in busy:
            bench.stim.ready(port, "line")
        lossless = held + queue_round(number, start + offset)
        rounds.append((offset, backlog, lossless))
        bench.sync()
        bench.drain(100)
    bench.settle()
    bench.run(keep_errors=True)
    bench.check_pacing(pacing)

    log = bench.log
    tails = Tails(log)
    worst = {"idle": (-1, None), "busy": (-1, None)}
    for offset, backlog, lossless in rounds:
        arrivals = [log.completed(port, index) for port, index, _, _ in lossless]
        if None in arrivals:
            bench.problems.append(f"offset {offset}: a lossless frame was not taken in")
            continue
        end = max(record.last for record in arrivals)
        later = {port for data, port in backlog.items()
                 if tails.get(port, data) and tails.get(port, data).first > end}
        if later != set(busy):
            bench.problems.append(f"offset {offset}: ports {sorted(set(busy) - later)} had no "
                                  f"backlog left when the lossless frames were in")
        for (port, _, data, dest), record in zip(lossless, arrivals):
            if not tails.get(dest, data):
                bench.problems.append(f"offset {offset}: lossless {port}->{dest} not delivered")
                continue
            latency = tails.get(dest, data).first - record.last
            kind = "busy" if dest in busy else "idle"
            limit = BUSY_LINE_LIMIT if dest in busy else LATENCY_LIMIT
            if latency > worst[kind][0]:
                worst[kind] = (latency, offset)
            if latency > limit:
                bench.problems.append(Miss("latency", f"offset {offset}: lossless {port}->{dest} "
                                           f"left {latency} cycles after its last byte in, "
                                           f"limit {limit}"))
    for kind, (latency, offset) in worst.items():
        figure(f"read_review_{name}_{kind}_max", latency, "cycles")
        figure(f"read_review_{name}_{kind}_max_offset", offset, "cycles")
    found = gaps(log)
    figure(f"read_review_{name}_gap_max", max(found.values(), default=0), "cycles")
    figure(f"read_review_{name}_gap_ports", sorted(found), "ports")
    figure(f"read_review_{name}_stall_max", max(log.stall.values(), default=0), "cycles")
    return rounds


def check_banks(bench, rounds, bank_of_round):
    """The lossless frames of every round start in the bank given for the round. The rule
    holds only when no frame was dropped."""
    dropped = {(port, counter): count for port in range(rm.NUM_PORTS)
               for counter, count in bench.model.counters[port].items()
               if counter.startswith("DROP_") and count}
    if dropped:
        bench.problems.append(f"frames dropped, so the first-cell banks are unknown: {dropped}")
        return
    banks = first_cell_banks(bench)
    for number, (offset, _, lossless) in enumerate(rounds):
        found = {banks[(port, index)] for port, index, _, _ in lossless}
        if found != {bank_of_round(number)}:
            bench.problems.append(f"offset {offset}: lossless first cells in banks {found}, "
                                  f"not {bank_of_round(number)}")


# Ingress pacing of the collision tests. The egress MACs run at 1 Gb/s in both.
COLLISION_PACINGS = ["line", "mac"]


def line_setup(bench, pacing="line"):
    bench.cfg(rm.HOLDOFF, 0)
    bench.pace_all(PACINGS[pacing][0])
    for port in range(rm.NUM_PORTS):
        bench.stim.ready(port, "line")


# An HSR-tagged GOOSE frame with a VLAN tag from interlink 8 to idle edge port 0, whose edit
# strips both tags (10 bytes ahead of the body), while ports 1 to 7 and 9 start frames
# together at 1 Gb/s

STRIP_BUSY = (1, 2, 3, 4, 5, 6, 7, 9)
STRIP_SIZE = 65
STRIP_GOOSE = 100
STRIPPED = 10


@pytest.mark.parametrize("pacing", COLLISION_PACINGS)
def test_strip_start_idle_port(bench, pacing):
    sender = Sender(bench)
    line_setup(bench, pacing)
    bench.cfg(rm.RED_CTRL, rm.MODE_HSR)
    bench.port_cfg(0, rm.PORT_CTRL, CTRL | rm.VLAN_STRIP << rm.VLAN_SHIFT)

    def queue_round(number, delay):
        bench.wait(delay)
        data = strip_frame(number)
        return [(rm.NUM_EDGE, sender.tx(rm.NUM_EDGE, data, 1 << 0), data, 0)]

    rounds = collision_run(bench, sender, "strip_start", STRIP_BUSY, STRIP_SIZE,
                           sweep(line_cycles(STRIP_SIZE)), 94, queue_round, pacing=pacing)

    # Both tags stripped ahead of the body
    tails = Tails(bench.log)
    for offset, _, lossless in rounds:
        for _, _, data, dest in lossless:
            rx = tails.get(dest, data)
            if rx and len(rx.data) != len(data) - STRIPPED:
                bench.problems.append(f"offset {offset}: {len(data)}-byte frame left with "
                                      f"{len(rx.data)} bytes")
    bench.finish()


# The same frame ending in one cycle with nine single-cell lossless frames, all first cells
# in one bank: eight to the busy ports, which take them together at their next pick, and
# one from interlink 9 to idle port 1

STRIP_DESTINATIONS = {**{port: port + 2 for port in range(rm.NUM_EDGE)}, 9: 1}
STRIP_ONE_BANK_BUSY = tuple(range(2, rm.NUM_PORTS))


def strip_frame(number):
    inner = frames.plain(STRIP_GOOSE - 6, 0xE1, number, tag=0xB30, da=frames.GOOSE_DA,
                         vlan=(5, 100), ethertype=frames.ETYPE_GOOSE)
    return frames.with_hsr(inner, number + 1, 0xA)


@pytest.mark.parametrize("pacing", COLLISION_PACINGS)
def test_strip_start_one_bank(bench, pacing):
    sender = Sender(bench)
    line_setup(bench, pacing)
    bench.cfg(rm.RED_CTRL, rm.MODE_HSR)
    bench.port_cfg(0, rm.PORT_CTRL, CTRL | rm.VLAN_STRIP << rm.VLAN_SHIFT)
    sender.steer(range(rm.NUM_PORTS), 0, 0xB20, 1)
    bench.sync()

    def queue_round(number, delay):
        bench.wait(delay)
        data = strip_frame(number)
        lossless = [(rm.NUM_EDGE, sender.tx(rm.NUM_EDGE, data, 1 << 0), data, 0)]
        for port, dest in STRIP_DESTINATIONS.items():
            data = goose_like(STRIP_SIZE, port, number, 0xB28)
            if port >= rm.NUM_EDGE:
                data = frames.with_hsr(goose_like(STRIP_SIZE, 0xE2, number, 0xB28),
                                       number + 1, 0xB)
            lossless.append((port, sender.tx(port, data, 1 << dest), data, dest))
        return lossless

    rounds = collision_run(bench, sender, "strip_one_bank", STRIP_ONE_BANK_BUSY, STRIP_SIZE,
                           sweep(line_cycles(STRIP_SIZE)), 94, queue_round, pacing=pacing)
    check_banks(bench, rounds, lambda number: number % 2)
    tails = Tails(bench.log)
    for offset, _, lossless in rounds:
        rx = tails.get(0, lossless[0][2])
        if rx and len(rx.data) != len(lossless[0][2]) - STRIPPED:
            bench.problems.append(f"offset {offset}: stripped frame left with {len(rx.data)} "
                                  f"bytes")
    bench.finish()


# Ten single-cell GOOSE frames end in one cycle with every first cell in one bank, so their
# last words are still held when idle ports 0 and 1 start reading them. Busy ports 2 to 9
# start two-cell backlog frames whose first cells are in that bank too, and take the GOOSE
# frames next.

HELD_BUSY = tuple(range(2, rm.NUM_PORTS))
HELD_BACKLOG = 130
HELD_DESTINATIONS = {port: (port + 1) % rm.NUM_PORTS for port in range(rm.NUM_PORTS)}


@pytest.mark.parametrize("pacing", COLLISION_PACINGS)
def test_held_word_one_bank(bench, pacing):
    sender = Sender(bench)
    line_setup(bench, pacing)

    # Backlog frames take two cells, so only the GOOSE frame moves a port's bank, and every
    # first cell of round n is in bank n mod 2
    sender.steer(range(rm.NUM_PORTS), 0, 0xB50, 1)
    bench.sync()

    def queue_round(number, delay):
        bench.wait(delay)
        lossless = []
        for port, dest in HELD_DESTINATIONS.items():
            data = goose_like(65, port, number, 0xB40)
            lossless.append((port, sender.tx(port, data, 1 << dest), data, dest))
        return lossless

    rounds = collision_run(bench, sender, "held_word", HELD_BUSY, HELD_BACKLOG,
                           sweep(line_cycles(HELD_BACKLOG), 2), 94, queue_round, pacing=pacing)
    check_banks(bench, rounds, lambda number: number % 2)
    bench.finish()


# Busy ports 2 to 9 take GOOSE frames in one cycle with every first cell in bank 0, while
# every ingress port writes best-effort frames at 1 Gb/s and a GOOSE frame to idle port 1
# ends at the offset

KEPT_BUSY = tuple(range(2, rm.NUM_PORTS))
KEPT_SIZE = 65
# Sends no GOOSE frame to a busy port
KEPT_IDLE_SENDER = 2


@pytest.mark.parametrize("pacing", COLLISION_PACINGS)
def test_kept_bank_writes(bench, pacing):
    sender = Sender(bench)
    line_setup(bench, pacing)

    # The busy ports hold their first backlog frames when the GOOSE frames are queued, so
    # all eight take them at their first pick after they start
    def held_round(number):
        sender.steer(range(rm.NUM_PORTS), 0, 0xB60 + number % 16, 1)
        lossless = []
        for dest in KEPT_BUSY:
            port = (dest + 2) % rm.NUM_PORTS
            data = goose_like(KEPT_SIZE, port, number, 0xB70)
            lossless.append((port, sender.tx(port, data, 1 << dest), data, dest))
        return lossless

    # Best-effort writes into both banks from every port, and the idle port's GOOSE frame
    def queue_round(number, delay):
        bench.wait(delay)
        data = goose_like(KEPT_SIZE, KEPT_IDLE_SENDER, number, 0xB80)
        lossless = [(KEPT_IDLE_SENDER, sender.tx(KEPT_IDLE_SENDER, data, 1 << 1), data, 1)]
        for port in range(rm.NUM_PORTS):
            for count in range(3):
                dest = KEPT_BUSY[(port + count) % len(KEPT_BUSY)]
                if dest == port:
                    dest = KEPT_BUSY[(port + count + 1) % len(KEPT_BUSY)]
                sender.tx(port, frames.plain(KEPT_SIZE, port, 3 * number + count, tag=0xB90),
                          1 << dest)
        return lossless

    rounds = collision_run(bench, sender, "kept_bank", KEPT_BUSY, KEPT_SIZE,
                           range(0, 2 * line_cycles(KEPT_SIZE), 2), 0, queue_round, held_round,
                           pacing)
    check_banks(bench, rounds, lambda number: 0)

    # The busy ports take their GOOSE frames together
    tails = Tails(bench.log)
    spread = 0
    for offset, _, lossless in rounds:
        starts = [tails.get(dest, data).first for _, _, data, dest in lossless
                  if dest in KEPT_BUSY and tails.get(dest, data)]
        if len(starts) == len(KEPT_BUSY):
            spread = max(spread, max(starts) - min(starts))
    name = "read_review_kept_bank" + ("" if pacing == "line" else f"_{pacing}")
    figure(f"{name}_busy_first_beat_spread", spread, "cycles")
    if spread > len(KEPT_BUSY) + 8:
        bench.problems.append(f"busy GOOSE first beats {spread} cycles apart, not one pick")
    bench.check_no_stall()
    bench.finish()


# A busy port takes best-effort frame B in the last bytes of frame A while nine egress ports
# whose MACs take a beat every cycle read lossless frames, and a GOOSE frame for the busy
# port arrives

READERS = tuple(range(1, rm.NUM_PORTS))
READER_FRAMES = 8
STREAM_DELAY = 645


def starved_frame(bench, busy_mode):
    port = 0
    bench.cfg(rm.HOLDOFF, 0)
    bench.pace_all("full")
    bench.stim.ready(port, "line")
    bench.wait(400)

    first = frames.plain(MAX_UNTAGGED, 1, 0, tag=0xBB0)
    second = frames.plain(MAX_UNTAGGED, 1, 1, tag=0xBB0)
    bench.tx(1, first, 1 << port)
    bench.tx(1, second, 1 << port)

    # Each reader is fed lossless frames at the full stream rate, so the buffer holds only
    # a few cells of them and no source needs pause. A leaves at 1 Gb/s, the first reader
    # frames are in about 300 cycles before its last 8 bytes, and the readers are then busy
    # for about 3,000 cycles.
    queued = []
    bench.wait(STREAM_DELAY)
    for number in range(READER_FRAMES):
        for reader in READERS:
            source = (reader + 1) % rm.NUM_PORTS
            if number % 2:
                data = goose_like(MAX_UNTAGGED, source, number, 0xBA0)
            else:
                data = frames.plain(MAX_UNTAGGED, source, number, tag=0xBA0,
                                    da=frames.SV_DA, ethertype=frames.ETYPE_SV)
            bench.tx(source, data, 1 << reader)
            queued.append((reader, data))

    # B is taken once A has at most 8 bytes left, then the GOOSE frame arrives at 1 Gb/s
    last_beat = -(-MAX_UNTAGGED // BEAT_BYTES)
    bench.stim.rxbeat(port, last_beat - 10)
    bench.stim.ready(port, busy_mode)
    bench.stim.rxbeat(port, last_beat - 1)
    bench.pace(1, "line")
    index = len(bench.stim.frames[1])
    goose = goose_like(64, 1, 2, 0xBC0)
    bench.tx(1, goose, 1 << port)
    bench.settle()
    bench.run(keep_errors=True)

    log = bench.log
    departure = departures(log)
    arrival = log.completed(1, index)
    missing = [data for data in (first, second, goose) if data not in departure]
    missing += [data for _, data in queued if data not in departure]
    if arrival is None or missing:
        bench.problems.append(f"{len(missing)} frames not delivered")
        return None
    after = [rx for rx in log.rx if rx.port == port and rx.first > departure[first].first]
    if not after or after[0].data != second:
        bench.problems.append("B was not the frame after A")
    if log.completed(1, 1).last >= departure[first].last - 2:
        bench.problems.append("B was not in before A's last 8 bytes")
    if arrival.last <= departure[first].last - 8:
        bench.problems.append("the GOOSE frame was in before A's last beats")
    latency = departure[goose].first - arrival.last
    if latency > BUSY_LINE_LIMIT:
        bench.problems.append(Miss("latency", f"GOOSE in at {arrival.last}, A out "
                                   f"{departure[first].first} to {departure[first].last}, B out "
                                   f"{departure[second].first} to {departure[second].last}, "
                                   f"GOOSE out at {departure[goose].first}: {latency} cycles, "
                                   f"limit {BUSY_LINE_LIMIT}"))
    readers_done = max(departure[data].last for _, data in queued)
    readers_start = min(departure[data].first for _, data in queued)
    if not readers_start < departure[first].last < readers_done:
        bench.problems.append(f"readers busy from {readers_start} to {readers_done}, not when A "
                              f"ended in {departure[first].last}")
    return latency, departure[first], departure[second], readers_done


def test_starved_best_effort_line(bench):
    result = starved_frame(bench, "line")
    if result:
        latency, first, second, readers_done = result
        figure("read_review_starved_line_wait", latency, "cycles")
        figure("read_review_starved_line_b_start_after_a", second.first - first.last, "cycles")
        figure("read_review_starved_line_readers_done", readers_done, "cycle")
    found = gaps(bench.log)
    figure("read_review_starved_line_gap_max", max(found.values(), default=0), "cycles")
    bench.finish()


def test_starved_best_effort_full(bench):
    # A MAC faster than the line is owed every beat no later than a 1 Gb/s line fed by the
    # beats it took, so B's last beat is due within the line time of the bytes ahead of it
    result = starved_frame(bench, "on")
    if result:
        latency, first, second, readers_done = result
        size = len(second.data)
        last_bytes = size - BEAT_BYTES * (-(-size // BEAT_BYTES) - 1)
        span = -(-(size - last_bytes) * BYTE_SUBCYCLES // SUBCYCLES)
        if second.last - second.first > span:
            bench.problems.append(f"B's last beat {second.last - second.first} cycles after its "
                                  f"first, line time {span}")
        figure("read_review_starved_full_wait", latency, "cycles")
        figure("read_review_starved_full_b_span", second.last - second.first, "cycles")
        figure("read_review_starved_full_b_start_after_a", second.first - first.last, "cycles")
        figure("read_review_starved_full_readers_done", readers_done, "cycle")
    bench.finish()
