# Egress ports that flush their queues with TX_EN clear, beside a port that sends and at a
# port that sends again

import random
from collections import Counter, defaultdict

import pytest

import frames
import kf_regmap as rm
from conftest import Miss
from test_continuity import every_cycle, offered_load
from test_load_span import offered_load as full_rate_load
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


class OpenFlush:
    """Frames kept for ports whose TX_EN is cleared and set again. The specification gives
    no time for a flush, so a frame still queued when its port sends again can be sent, and
    one queued behind the port's backlog when TX_EN is cleared can be flushed. A frame that
    arrived before the write that set TX_EN again may therefore leave or not, and one that
    arrived after the write that cleared it must not leave before that. Every frame leaves
    at most once and in the order of its source and class, and TX_FRAMES, TX_BYTES and
    TX_FLUSH count exactly what left and what did not."""

    TRANSMIT = ("TX_FRAMES", "TX_BYTES", "TX_FLUSH")

    def __init__(self, bench, ports):
        self.bench = bench
        self.ports = tuple(ports)
        self.frames = defaultdict(list)
        self.windows = {}
        self.reads = {}

    def add(self, port, source, index, data, cls, key):
        """Frame index of source, kept for port in class cls, during the window named key."""
        self.frames[port].append((source, index, data, cls, key))

    def window(self, port, key, clear, enable):
        """APB positions of the writes that clear and set TX_EN of port in window key."""
        self.windows[(port, key)] = (clear, enable)

    def read_counters(self):
        """Every counter of every port, the transmit counters of the open ports unchecked."""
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
        """Check the frames of the open ports and their transmit counters, and take the
        frames that may have been flushed out of the model compare."""
        bench = self.bench
        log = bench.log
        model = bench.model
        out = defaultdict(list)
        for rx in (rx for rx in log.rx if not rx.abort):
            out[rx.port].append(rx)
        open_sets = {}
        left = 0
        for port in self.ports:
            open_data = set()
            early = set()
            for source, index, data, _, key in self.frames[port]:
                clear, enable = (log.apb[position].cycle for position in self.windows[(port, key)])
                arrival = log.completed(source, index)
                if arrival is not None and arrival.last < enable:
                    open_data.add(data)
                    if arrival.last > clear:
                        early.add((data, enable))
            seen = [rx for rx in out[port] if rx.data in open_data]
            left += len(seen)
            for data, enable in early:
                if any(rx.data == data and rx.first <= enable for rx in seen):
                    bench.problems.append(f"port {port}: a frame that arrived with TX_EN clear "
                                          f"left before the write that set it")
            repeated = [data for data, count in Counter(rx.data for rx in seen).items()
                        if count > 1]
            if repeated:
                bench.problems.append(f"port {port}: {len(repeated)} frames left twice")

            # Per source and class the frames that left keep their order
            known = {data: (source, cls) for source, _, data, cls, _ in self.frames[port]}
            planned = defaultdict(list)
            for source, _, data, cls, _ in self.frames[port]:
                planned[(source, cls)].append(data)
            found = defaultdict(list)
            for rx in out[port]:
                if rx.data in known:
                    found[known[rx.data]].append(rx.data)
            for stream, datas in found.items():
                position = iter(planned[stream])
                if not all(data in position for data in datas):
                    bench.problems.append(f"port {port}: frames of source {stream[0]} class "
                                          f"{stream[1]} left out of order")

            reads = {counter: log.apb[self.reads[(port, counter)]].data
                     for counter in self.TRANSMIT}
            kept = model.counters[port]["TX_FLUSH"] + model.counters[port]["TX_FRAMES"]
            want = {"TX_FRAMES": len(out[port]),
                    "TX_BYTES": sum(len(rx.data) for rx in out[port]),
                    "TX_FLUSH": kept - len(out[port])}
            for counter, value in want.items():
                if reads[counter] != value:
                    bench.problems.append(f"port {port}: {counter} {reads[counter]}, "
                                          f"{value} from the frames seen")
            open_sets[port] = open_data
        figure(f"{name}_open_frames_sent", left, "frames")

        egress = bench.egress
        bench.egress = lambda: {port: [data for data in found if data not in
                                       open_sets.get(port, ())]
                                for port, found in egress().items()}
        for port in self.ports:
            model.sent[port] = [record for record in model.sent[port]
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
ENABLE_T = range(40, 316, 25)
GOOSE_SOURCE = 9
GOOSE_SIZE = 64
# Cycles from the GOOSE frame's command to its last beat at the full AXI rate, from a pause
# command to the pready of the write that follows it, and from the pause change to that
# pready
GOOSE_TO_LAST = GOOSE_SIZE // 4 + 1
PAUSE_TO_READY = 3
REPAUSE_TO_READY = 2


def enable_with_goose(bench, port, delay, lag, number, tag):
    """delay cycles on, pause the best-effort priorities of port, set its TX_EN two cycles
    later and end a GOOSE frame from interlink 9 to it lag cycles after the write's pready.
    The GOOSE frame is queued first, so that its last beat lands there. Returns the GOOSE
    frame as (index, data, write)."""
    lead = GOOSE_TO_LAST - lag - PAUSE_TO_READY
    bench.wait(delay - lead)
    data = goose_like(GOOSE_SIZE, GOOSE_SOURCE, number, tag)
    index = len(bench.stim.frames[GOOSE_SOURCE])
    bench.tx(GOOSE_SOURCE, data, 1 << port)
    bench.wait(lead)
    bench.stim.pause(port, BEST_EFFORT_PAUSE)
    bench.port_cfg(port, rm.PORT_CTRL, CTRL)
    write = len(bench.apb) - 1
    bench.at_log(lambda log: (log.apb[write].cycle - REPAUSE_TO_READY, -1),
                 lambda model: model.pause(port, BEST_EFFORT_PAUSE))
    return index, data, write


def check_enable(bench, port, goose, lag, label):
    """The GOOSE frame of enable_with_goose against its plan and target 4. Returns its
    latency, None when it was not measured."""
    log = bench.log
    index, data, write = goose
    ready = log.apb[write].cycle
    arrival = log.completed(GOOSE_SOURCE, index)
    rise = [cycle for cycle, which, mask in log.pause_state
            if which == port and mask == BEST_EFFORT_PAUSE and cycle <= ready]
    out = [rx for rx in log.rx if rx.port == port and rx.data == data]
    if arrival is None or not rise or len(out) != 1:
        bench.problems.append(f"{label}: GOOSE taken {arrival is not None}, sent {len(out)} "
                              f"times, pause risen {bool(rise)}")
        return None
    if (ready - rise[-1], arrival.last - ready) != (REPAUSE_TO_READY, lag):
        bench.problems.append(f"{label}: pready {ready - rise[-1]} cycles after the pause, "
                              f"GOOSE in at pready + {arrival.last - ready}, planned "
                              f"{REPAUSE_TO_READY} and {lag}")
    ahead = [rx for rx in log.rx if rx.port == port and not rx.abort and rx is not out[0]
             and rx.first < out[0].first and rx.last >= arrival.last]
    if ahead:
        bench.problems.append(f"{label}: port {port} was not idle when the GOOSE frame was in")
        return None
    latency = out[0].first - arrival.last
    if latency > LATENCY_LIMIT:
        bench.problems.append(Miss("latency", f"{label}, d {lag}: GOOSE to port {port} in at "
                                   f"{arrival.last}, TX_EN set by pready at {ready}, out at "
                                   f"{out[0].first}: {latency} cycles, limit {LATENCY_LIMIT}"))
    return latency


def test_enable_after_flush(bench):
    roomy_pools(bench)
    bench.pace_all("full")
    bench.wait(400)
    flushing = tuple(ENABLE_FEEDERS)
    open_flush = OpenFlush(bench, (0,))
    rounds = []
    for number, delay in enumerate(ENABLE_T):
        lag = number % 4
        bench.pause_together([(port, BEST_EFFORT_PAUSE) for port in flushing])
        for port in flushing if number == 0 else (0,):
            bench.port_cfg(port, rm.PORT_CTRL, DISABLED)
        clear = len(bench.apb) - 1
        for count in range(ENABLE_FRAMES):
            for port, feeder in ENABLE_FEEDERS.items():
                index = number * ENABLE_FRAMES + count
                data = frames.plain(LONG_SIZE, feeder, index, tag=0xF10,
                                    vlan=(count % ENABLE_PRIOS, 10))
                bench.tx(feeder, data, 1 << port)
                if port == 0:
                    open_flush.add(0, feeder, index, data, count % ENABLE_PRIOS, number)
        bench.sync()
        flush = bench.pause_together([(port, 0) for port in flushing])
        goose = enable_with_goose(bench, 0, delay, lag, number, 0xF18)
        open_flush.window(0, number, clear, goose[2])
        rounds.append((delay, lag, flush, goose))
        bench.sync()
        bench.drain(200)

        # What port 0 did not flush leaves once its pause falls
        bench.pause(0, 0)
        bench.sync()
        bench.drain(200)
    bench.sync()
    bench.drain()
    open_flush.read_counters()
    bench.run()

    name = "flush_enable"
    log = bench.log
    latencies = []
    for delay, lag, flush, goose in rounds:
        label = f"T {delay}"
        rise = pause_fall(log, 0, log.apb[flush].cycle, BEST_EFFORT_PAUSE)
        fall = pause_fall(log, 0, log.apb[flush].cycle)
        if rise is None or fall is None or rise - fall != delay:
            bench.problems.append(f"{label}: pause fell at {fall} and rose at {rise}")
        sent = [rx for rx in log.rx if rx.port == 0 and not rx.abort
                and log.apb[flush].cycle < rx.first < log.apb[goose[2]].cycle]
        if sent:
            bench.problems.append(f"{label}: port 0 sent {len(sent)} frames with TX_EN clear")
        latencies.append(check_enable(bench, 0, goose, lag, label))
    figure(f"{name}_latency", latencies, "cycles")
    figure(f"{name}_latency_max", max((cycles for cycles in latencies if cycles is not None),
                                      default=-1), "cycles")
    open_flush.check(name)
    bench.finish()


# TX_EN cleared and set at random under multicast traffic. Each round four ports send bursts
# of best-effort multicast frames at the full AXI rate, and two to five other edge ports
# have their best-effort priorities paused and TX_EN cleared, so that their copies queue.
# The pause falls during the bursts or after them, and the ports flush together. T cycles
# later the first of them sends again with a GOOSE frame as in the test above, while the
# bursts may still run. Every egress MAC runs at the full AXI rate.

RANDOM_ROUNDS = 24
RANDOM_SENDERS = 4
RANDOM_SIZES = (64, 65, 128, 256, 500, 1024, 1518)
RANDOM_BURST = range(1500, 3001)
# The flush starts this share of the burst in, and the GOOSE frame's write follows it by T
RANDOM_FLUSH_AT = (0.7, 1.1)
RANDOM_T = range(20, 321)


def random_round(bench, rng, number, open_flush):
    """One round. A sender writes its own PORT_CTRL never, because the model applies a
    PORT_CTRL write that meets an ingress frame of its port only after that frame."""
    edge = list(range(GOOSE_SOURCE))
    senders = rng.sample(edge, RANDOM_SENDERS)
    quiet = [port for port in edge if port not in senders]
    toggled = rng.sample(quiet, rng.randint(2, len(quiet)))
    burst = rng.choice(RANDOM_BURST)
    flush_at = int(burst * rng.uniform(*RANDOM_FLUSH_AT))
    delay = rng.choice(RANDOM_T)
    lag = rng.randrange(4)

    bench.pause_together([(port, BEST_EFFORT_PAUSE) for port in toggled])
    clears = {}
    for port in toggled:
        bench.port_cfg(port, rm.PORT_CTRL, DISABLED)
        clears[port] = len(bench.apb) - 1

    # Bursts of frames to one to three ports, a paused one among them
    for source in senders:
        beats = burst
        while beats > 0:
            size = rng.choice(RANDOM_SIZES)
            targets = [port for port in range(rm.NUM_PORTS) if port != source]
            dests = set(rng.sample(targets, rng.randint(0, 2))) | {rng.choice(toggled)}
            prio = rng.randrange(4)
            index = len(bench.stim.frames[source])
            data = frames.plain(size, source, index, tag=0xF20, vlan=(prio, 10))
            bench.tx(source, data, sum(1 << port for port in dests))
            for port in dests & set(toggled):
                open_flush.add(port, source, index, data, prio, number)
            beats -= -(-size // 4)

    bench.wait(flush_at)
    bench.pause_together([(port, 0) for port in toggled])
    goose = enable_with_goose(bench, toggled[0], delay, lag, number, 0xF28)
    open_flush.window(toggled[0], number, clears[toggled[0]], goose[2])
    bench.sync()
    bench.drain(100)
    bench.pause(toggled[0], 0)
    for port in toggled[1:]:
        bench.port_cfg(port, rm.PORT_CTRL, CTRL)
        open_flush.window(port, number, clears[port], len(bench.apb) - 1)
    bench.sync()
    bench.drain(200)
    return toggled[0], lag, goose


@pytest.mark.parametrize("seed", range(1, 4))
def test_enable_random(bench, seed):
    rng = random.Random(0xF30 + seed)
    roomy_pools(bench)
    bench.pace_all("full")
    bench.wait(400)
    open_flush = OpenFlush(bench, range(GOOSE_SOURCE))
    rounds = [random_round(bench, rng, number, open_flush) for number in range(RANDOM_ROUNDS)]
    bench.sync()
    bench.drain()
    open_flush.read_counters()
    bench.run()

    name = f"flush_random_{seed}"
    latencies = [check_enable(bench, port, goose, lag, f"round {number}")
                 for number, (port, lag, goose) in enumerate(rounds)]
    measured = [cycles for cycles in latencies if cycles is not None]
    figure(f"{name}_latency_max", max(measured, default=-1), "cycles")
    figure(f"{name}_latency_over_limit", sum(cycles > LATENCY_LIMIT for cycles in measured),
           "rounds")
    open_flush.check(name)
    full_rate_load(bench, name)
    bench.finish()
