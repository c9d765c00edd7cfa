# Egress ports that flush their queues with TX_EN clear, beside a port that sends and at a
# port that sends again

from collections import Counter, defaultdict

import pytest

import frames
import kf_regmap as rm
from conftest import Miss
from test_continuity import every_cycle, offered_load
from test_targets import CTRL, LATENCY_LIMIT, figure, goose_like

# Pools large enough that nothing is dropped: 8 x 230 + 200 cells, within the 2,048
POOL_GUARANTEED = 230
POOL_SHARED = 200
LONG_SIZE = 1518
BEST_EFFORT_PAUSE = 0x0F
DISABLED = CTRL & ~rm.TX_EN


def roomy_pools(bench):
    for cls in range(rm.NUM_CLASSES):
        bench.cfg(rm.GUAR_SIZE + 4 * cls, POOL_GUARANTEED)
    bench.cfg(rm.SHARED_SIZE, POOL_SHARED)


def pause_fall(log, port, after, mask=0):
    """First cycle after `after` in which the pause state of port changed to mask."""
    return next((cycle for cycle, which, state in log.pause_state
                 if which == port and cycle > after and state == mask), None)


def counter_reads(bench, port, names):
    """Unchecked reads of a port's counters, to be checked against what was seen. Returns
    the APB positions by counter name."""
    positions = {}
    for name in names:
        positions[name] = len(bench.apb)
        bench.rd(rm.stat_reg(port, name), check=False)
    return positions


class OpenFlush:
    """Frames kept for a port whose flush the specification leaves open. A flush takes as
    long as the port needs, so a frame still queued when the pause of its class rises again
    and TX_EN is set is sent later, and a frame queued behind the port's backlog when TX_EN
    is cleared is flushed. Each such frame leaves at most once, in the order of its source
    and class, and TX_FRAMES, TX_BYTES and TX_FLUSH count exactly what left and what did
    not."""

    TRANSMIT = ("TX_FRAMES", "TX_BYTES", "TX_FLUSH")

    def __init__(self, bench, ports):
        self.bench = bench
        self.ports = tuple(ports)
        self.frames = defaultdict(list)
        self.streams = {}
        self.reads = {}

    def add(self, port, data, stream):
        """A frame kept for port, with its (source, class)."""
        self.frames[port].append(data)
        self.streams[data] = stream

    def read_counters(self):
        """Every counter of every port, those above of the open ports unchecked."""
        bench = self.bench
        for port in range(rm.NUM_PORTS):
            for name in rm.PORT_COUNTERS:
                if port in self.ports and name in self.TRANSMIT:
                    self.reads[(port, name)] = len(bench.apb)
                    bench.rd(rm.stat_reg(port, name), check=False)
                else:
                    bench.rd(rm.stat_reg(port, name))
        bench.read_counters(ports=())

    def check(self, name):
        """Take the open frames out of the model compare and check them and the transmit
        counters of their ports."""
        bench = self.bench
        log = bench.log
        model = bench.model
        seen = bench.egress()
        left = 0
        for port in self.ports:
            open_frames = set(self.frames[port])
            got = [data for data in seen.get(port, []) if data in open_frames]
            left += len(got)
            repeated = [data for data, count in Counter(got).items() if count > 1]
            if repeated:
                bench.problems.append(f"port {port}: {len(repeated)} flushed frames sent twice")
            order = [data for data in self.frames[port] if data in set(got)]
            streams = defaultdict(list)
            for data in got:
                streams[self.streams[data]].append(data)
            for data in order:
                if streams[self.streams[data]].pop(0) != data:
                    bench.problems.append(f"port {port}: frames left after the flush out of "
                                          f"order")
                    break
            sent = [data for data in seen.get(port, []) if data not in open_frames]
            reads = {counter: log.apb[self.reads[(port, counter)]].data
                     for counter in self.TRANSMIT}
            want = {"TX_FRAMES": len(sent) + len(got),
                    "TX_BYTES": sum(map(len, sent)) + sum(map(len, got)),
                    "TX_FLUSH": model.counters[port]["TX_FLUSH"]
                    + model.counters[port]["TX_FRAMES"] - len(sent) - len(got)}
            for counter, value in want.items():
                if reads[counter] != value:
                    bench.problems.append(f"port {port}: {counter} {reads[counter]}, "
                                          f"{value} from the frames seen")
        figure(f"{name}_flush_open_sent", left, "frames")
        egress = bench.egress
        open_sets = {port: set(self.frames[port]) for port in self.ports}
        bench.egress = lambda: {port: [data for data in found if data not in
                                       open_sets.get(port, ())]
                                for port, found in egress().items()}
        model_sent = model.sent
        for port in self.ports:
            model_sent[port] = [record for record in model_sent[port]
                                if record.data not in open_sets[port]]


# One port sends while eight others flush together. Ports 1 to 8 each hold ten long frames
# of PCP 0 to 4 behind pause, with TX_EN clear, and interlink 9 sends short frames to port 0
# at the full AXI rate. Every egress MAC runs at 1 Gb/s. The pause falls 100 cycles after
# the short frames start, and the eight ports release 960 cells while port 0 sends.

SENDER_FEEDERS = {**{port: port + 1 for port in range(1, 8)}, 8: 1}
SENDER_FRAMES = 10
SENDER_PRIOS = 5
SENDER_SHORT = 40
SENDER_SOURCE = 9
SENDER_LEAD = 100


@pytest.mark.parametrize("size", [60, 64, 100])
def test_send_beside_flush(bench, size):
    roomy_pools(bench)
    bench.pace_all("full")
    for port in range(rm.NUM_PORTS):
        bench.stim.ready(port, "line")
    flushing = tuple(SENDER_FEEDERS)
    bench.pause_together([(port, (1 << SENDER_PRIOS) - 1) for port in flushing])
    for port in flushing:
        bench.port_cfg(port, rm.PORT_CTRL, DISABLED)
    bench.wait(400)
    for index in range(SENDER_FRAMES):
        for port, feeder in SENDER_FEEDERS.items():
            bench.tx(feeder, frames.plain(LONG_SIZE, feeder, index, tag=0xF00,
                                          vlan=(index % SENDER_PRIOS, 10)), 1 << port)
    bench.sync()
    bench.wait(100)

    short = [frames.plain(size, SENDER_SOURCE, index, tag=0xF08) for index in range(SENDER_SHORT)]
    for data in short:
        bench.tx(SENDER_SOURCE, data, 1 << 0)
    bench.wait(SENDER_LEAD)
    release = bench.pause_together([(port, 0) for port in flushing])
    bench.settle()
    bench.run(keep_errors=True)

    name = f"flush_beside_{size}"
    log = bench.log
    out = [rx for rx in log.rx if rx.port == 0 and not rx.abort]
    fall = pause_fall(log, flushing[0], bench.cycle_of(release))
    if len(out) != SENDER_SHORT or fall is None:
        bench.problems.append(f"port 0 sent {len(out)} frames, pause fall {fall}")
    else:
        figure(f"{name}_fall_after_first_beat_in", fall - log.completed(SENDER_SOURCE, 0).first,
               "cycles")
        during = sum(1 for rx in out if rx.last > fall)
        figure(f"{name}_frames_after_fall", during, "frames")
        if during < SENDER_SHORT // 2:
            bench.problems.append(f"only {during} frames left port 0 after the flush began")
    every_cycle(bench, name)
    lows = [run for run in log.tvalid_low if run[0] == 0]
    starts = sorted(rx.first for rx in out)
    figure(f"{name}_tvalid_low_total", sum(run[2] for run in lows), "cycles")
    figure(f"{name}_first_frame_with_tvalid_low",
           starts.index(lows[0][3]) + 1 if lows and lows[0][3] in starts else None, "frame")
    load = offered_load(bench, name, {port: "full" for port in range(rm.NUM_PORTS)})
    if out:
        figure(f"{name}_load_while_sending", f"{load(out[0].first, out[-1].last):.3f}",
               "words a cycle")
    bench.finish()


# A GOOSE frame to a port whose TX_EN is set again while its flush may still run. Ports 0
# to 8 each hold eight long frames of PCP 0 to 3 behind pause with TX_EN clear, and the
# nine flush together. T cycles later port 0's best-effort priorities are paused again, two
# cycles after that a write sets its TX_EN with pready in cycle w, and a GOOSE frame from
# interlink 9 ends in cycle w + d. Port 0 has taken only flushed frames, so it is idle.

ENABLE_FEEDERS = {port: port + 1 for port in range(9)}
ENABLE_FRAMES = 8
ENABLE_PRIOS = 4
ENABLE_SOURCE = 9
ENABLE_T = range(40, 316, 25)
GOOSE_SIZE = 64
GOOSE_BEATS = GOOSE_SIZE // 4
# Cycles from the GOOSE frame's command to its last beat, from the pause command to the
# pready of the write that follows it, and from the pause change to that pready
GOOSE_TO_LAST = GOOSE_BEATS + 1
PAUSE_TO_READY = 3
REPAUSE_TO_READY = 2


def enable_round(bench, number, delay, lag, open_flush):
    """One round: flood, flush, and the GOOSE frame against the write that sets TX_EN.
    Returns the GOOSE frame's (index, data) and the APB positions of the flush and of the
    write."""
    flushing = tuple(ENABLE_FEEDERS)
    bench.pause_together([(port, BEST_EFFORT_PAUSE) for port in flushing])
    for port in flushing if number == 0 else (0,):
        bench.port_cfg(port, rm.PORT_CTRL, DISABLED)
    for index in range(ENABLE_FRAMES):
        for port, feeder in ENABLE_FEEDERS.items():
            data = frames.plain(LONG_SIZE, feeder, number * ENABLE_FRAMES + index, tag=0xF10,
                                vlan=(index % ENABLE_PRIOS, 10))
            bench.tx(feeder, data, 1 << port)
            if port == 0:
                open_flush.add(0, data, (feeder, index % ENABLE_PRIOS))
    bench.sync()
    flush = bench.pause_together([(port, 0) for port in flushing])

    # The GOOSE frame goes first, so that its last beat lands lag cycles after pready
    lead = GOOSE_TO_LAST - lag - PAUSE_TO_READY
    bench.wait(delay - lead)
    goose = goose_like(GOOSE_SIZE, ENABLE_SOURCE, number, 0xF18)
    index = len(bench.stim.frames[ENABLE_SOURCE])
    bench.tx(ENABLE_SOURCE, goose, 1 << 0)
    bench.wait(lead)
    bench.stim.pause(0, BEST_EFFORT_PAUSE)
    bench.at_log(lambda log: (pause_fall(log, 0, log.apb[flush].cycle, BEST_EFFORT_PAUSE), -1),
                 lambda model: model.pause(0, BEST_EFFORT_PAUSE))
    bench.port_cfg(0, rm.PORT_CTRL, CTRL)
    write = len(bench.apb) - 1
    bench.sync()
    bench.drain(200)

    # What port 0 did not flush leaves once its pause falls
    bench.pause(0, 0)
    bench.sync()
    bench.drain(200)
    return index, goose, flush, write


def test_enable_after_flush(bench):
    roomy_pools(bench)
    bench.pace_all("full")
    bench.wait(400)
    open_flush = OpenFlush(bench, (0,))
    rounds = []
    for number, delay in enumerate(ENABLE_T):
        lag = number % 4
        rounds.append((delay, lag, *enable_round(bench, number, delay, lag, open_flush)))
    bench.sync()
    bench.drain()
    open_flush.read_counters()
    bench.run()

    name = "flush_enable"
    log = bench.log
    worst = -1
    taken = []
    for delay, lag, index, goose, flush, write in rounds:
        arrival = log.completed(ENABLE_SOURCE, index)
        ready = log.apb[write].cycle
        start = log.apb[flush].cycle
        fall = pause_fall(log, 0, start)
        rise = pause_fall(log, 0, start, BEST_EFFORT_PAUSE)
        out = [rx for rx in log.rx if rx.port == 0 and rx.data == goose]
        if arrival is None or fall is None or rise is None or len(out) != 1:
            bench.problems.append(f"T {delay}: GOOSE taken {arrival is not None}, sent "
                                  f"{len(out)} times, pause changes {fall} {rise}")
            continue
        if (rise - fall, ready - rise, arrival.last - ready) != (delay, REPAUSE_TO_READY, lag):
            bench.problems.append(f"T {delay}: re-paused {rise - fall} cycles after the flush, "
                                  f"pready {ready - rise} after that, GOOSE in at pready + "
                                  f"{arrival.last - ready}, planned {delay}, "
                                  f"{REPAUSE_TO_READY} and {lag}")
        ahead = [rx for rx in log.rx if rx.port == 0 and not rx.abort and start < rx.first
                 and rx.first < out[0].first]
        if ahead:
            bench.problems.append(f"T {delay}: port 0 sent {len(ahead)} frames before the "
                                  f"GOOSE frame")
            continue
        latency = out[0].first - arrival.last
        taken.append(latency)
        worst = max(worst, latency)
        if latency > LATENCY_LIMIT:
            bench.problems.append(Miss("latency", f"T {delay}, d {lag}: GOOSE in at "
                                       f"{arrival.last}, TX_EN set by pready at {ready}, "
                                       f"out at {out[0].first}: {latency} cycles, limit "
                                       f"{LATENCY_LIMIT}"))
    figure(f"{name}_latency", taken, "cycles")
    figure(f"{name}_latency_max", worst, "cycles")
    open_flush.check(name)
    bench.finish()
