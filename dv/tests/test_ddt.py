# Duplicate discard seen at the top level

import random
import struct
from collections import defaultdict

import pytest
from scapy.all import Raw

import frames
import kf_regmap as rm
import kftm_sim as sim
from conftest import PACINGS, Bench, Miss
from test_targets import LATENCY_LIMIT, figure, goose_like, sent_frames

MODES = ["prp", "hsr"]
MODE_VALUE = {"prp": rm.MODE_PRP, "hsr": rm.MODE_HSR}
INTERLINK_A = 8
INTERLINK_B = 9
INTERLINKS = (INTERLINK_A, INTERLINK_B)
EDGE_MASK = (1 << rm.NUM_EDGE) - 1
ALL_MASK = (1 << rm.NUM_PORTS) - 1
PEER_DA = "02:4b:46:ee:00:01"
MARK_PORT = 0xDD

# The tick period in progress at reset is the reset value of DDT_TICK, and a new value may
# only apply from the next period. Tests that need entries to expire wait this long first.
RESET_TICK = 160000
TICK = 64

# Pairs closer than this may enter the frame pipeline in either order, so the copy that is
# discarded, and the ingress port that counts it, is not fixed.
ORDER_FREE = 64


class AgingBench(Bench):
    """Bench whose model ticks every DDT_TICK cycles from the write of DDT_TICK. The tick
    phase of the design is free, so stimulus keeps every copy out of the tick that decides."""

    def __init__(self, name, seed=1):
        super().__init__(name, seed)
        self.tick = None
        self.tick_mark = None
        self.origin = None
        self.last_of = {}
        self.outcome_of = {}

    def set_aging(self, tick, forget):
        # Write in the order that keeps DDT_TICK * (255 - DDT_FORGET) accepted throughout
        if rm.aging_too_fast(tick, self.model.values[rm.DDT_FORGET]):
            self.cfg(rm.DDT_FORGET, forget)
            self.cfg(rm.DDT_TICK, tick)
            self.tick_mark = len(self.apb) - 1
        else:
            self.cfg(rm.DDT_TICK, tick)
            self.tick_mark = len(self.apb) - 1
            self.cfg(rm.DDT_FORGET, forget)
        self.tick = tick

    def replay(self):
        self.last_of = {(record.port, record.index): record.last for record in self.log.txq}
        if self.tick_mark is not None and len(self.log.apb) == len(self.apb):
            self.origin = self.log.apb[self.tick_mark].cycle
        super().replay()

    def _apply_frame(self, frame):
        if self.origin is not None:
            elapsed = self.last_of[(frame.port, frame.index)] - self.origin
            ticks = max(0, elapsed // self.tick)
            if ticks > self.model.ticks:
                self.model.tick(ticks - self.model.ticks)
        before = len(self.model.outcomes)
        super()._apply_frame(frame)
        if len(self.model.outcomes) > before:
            self.outcome_of[(frame.port, frame.index)] = self.model.outcomes[-1]

    def last(self, frame):
        return self.last_of.get((frame.port, frame.index))


@pytest.fixture
def aging(request):
    name = request.node.name.replace("[", "_").replace("]", "").replace("/", "_")
    return AgingBench(name)


# Frames

def source_mac(value):
    return ":".join(f"{value >> shift & 0xFF:02x}" for shift in range(40, -8, -8))


def copies(mode, sa, seq, size, number, tag):
    """Copy A and copy B of one redundant frame of size bytes, as a peer sends them."""
    header = frames.head(PEER_DA, sa, None, frames.ETYPE_TEST)
    inner = frames.fit(header / Raw(frames.marker(tag, MARK_PORT, number)), size - 6,
                       tag * 7919 + number)
    if mode == "prp":
        return [frames.with_prp(inner, seq, lan) for lan in (0xA, 0xB)]
    return [frames.with_hsr(inner, seq, path) for path in (0xA, 0xB)]


class Pair:
    def __init__(self, number, mode, sa, seq, size, dest, tag):
        self.number = number
        self.dest = dest
        self.data = dict(zip(INTERLINKS, copies(mode, sa, seq, size, number, tag)))
        self.sent = []

    def send(self, bench, port):
        self.sent.append(bench.tx(port, self.data[port], self.dest))

    def skew(self, bench, later=1):
        """Cycles between the last beats of the first copy and a later one."""
        first, other = bench.last(self.sent[0]), bench.last(self.sent[later])
        return None if first is None or other is None else other - first


def delivered(log, tag):
    """Copies of each pair seen on each egress port, found by the pair's marker."""
    prefix = struct.pack(">HBB", tag, 0x5A, MARK_PORT)
    counts = defaultdict(lambda: defaultdict(int))
    for record in log.rx:
        if record.abort:
            continue
        position = record.data.find(prefix)
        if position >= 0:
            number = struct.unpack(">I", record.data[position + 4:position + 8])[0]
            counts[record.port][number] += 1
    return counts


def expected_copies(pair, port, expired=False):
    """Copies on one egress port by the table rules: an edge port gets the frame once, or
    once more when the later copy came after the entry expired. An interlink in the mask gets
    exactly one copy, the one that arrived on the other interlink."""
    if not pair.dest >> port & 1:
        return 0
    if port < rm.NUM_EDGE:
        return 2 if expired else 1
    return 1


# Setup and checks

def setup(bench, mode, tick=TICK, forget=8, pace="full", settle_ticks=False):
    bench.cfg(rm.RED_CTRL, MODE_VALUE[mode])
    bench.cfg(rm.HOLDOFF, 0)
    bench.set_aging(tick, forget)
    for port in INTERLINKS:
        bench.pace(port, pace)
    bench.wait(RESET_TICK + 4 * tick if settle_ticks else 400)


def read_drop_dup(bench):
    """DROP_DUP of both interlinks, unchecked by the bench since the order of copies close
    in time is free. Returns the model's values at the read and the read marks."""
    model_dup = {}
    bench.action(lambda model: model_dup.update(
        {port: model.counters[port]["DROP_DUP"] for port in INTERLINKS}))
    marks = {}
    for port in INTERLINKS:
        bench.rd(rm.stat_reg(port, "DROP_DUP"), check=False)
        marks[port] = len(bench.apb) - 1
    return model_dup, marks


def read_all(bench):
    model_dup, marks = read_drop_dup(bench)
    for port in range(rm.NUM_PORTS):
        for name in rm.PORT_COUNTERS:
            if not (port in INTERLINKS and name == "DROP_DUP"):
                bench.rd(rm.stat_reg(port, name))
    for cls in range(rm.NUM_CLASSES):
        bench.rd(rm.DROP_CLASS + 4 * cls)
    bench.rd(rm.DUP_DISCARD)
    bench.rd(rm.OWN_REMOVED)
    bench.rd(rm.DDT_OVERFLOW, check=False)
    marks["overflow"] = len(bench.apb) - 1
    bench.rd(rm.STATUS)
    bench.rd(rm.NODE_SEQ)
    return model_dup, marks


def check_drop_dup(bench, model_dup, marks, pairs):
    """DROP_DUP of both interlinks together as the model has it. Each one may differ from the
    model only by the pairs in free order whose discarded copy the model puts on the other
    interlink."""
    seen = {port: bench.log.apb[marks[port]].data for port in INTERLINKS}
    if sum(seen.values()) != sum(model_dup.values()):
        bench.problems.append(f"DROP_DUP on the interlinks {seen}, model {model_dup}")
        return
    swappable = {port: 0 for port in INTERLINKS}
    for pair in pairs:
        skew = pair.skew(bench)
        if skew is None or abs(skew) >= ORDER_FREE:
            continue
        for frame in pair.sent:
            if bench.outcome_of.get((frame.port, frame.index)) == "duplicate":
                swappable[frame.port] += 1
    low = model_dup[INTERLINK_A] - swappable[INTERLINK_A]
    high = model_dup[INTERLINK_A] + swappable[INTERLINK_B]
    if not low <= seen[INTERLINK_A] <= high:
        bench.problems.append(f"DROP_DUP on the interlinks {seen}, model {model_dup}, port "
                              f"{INTERLINK_A} may range from {low} to {high}")


def check_egress_sets(bench):
    """Every egress port sends the frames the model sends, in any order."""
    problems = sim.check_aborts(bench.log)
    expected = bench.model.expected()
    seen = bench.egress()
    for port in range(rm.NUM_PORTS):
        want = sorted(expected[port])
        got = sorted(seen.get(port, []))
        if want != got:
            missing = len([data for data in set(want) if want.count(data) > got.count(data)])
            extra = len([data for data in set(got) if got.count(data) > want.count(data)])
            problems.append(f"port {port}: {len(got)} frames, model {len(want)} "
                            f"({missing} short, {extra} over)")
    bench.problems.extend(problems)


def check_copies(bench, pairs, tag, expired=lambda pair: False):
    counts = delivered(bench.log, tag)
    wrong = []
    for pair in pairs:
        for port in range(rm.NUM_PORTS):
            want = expected_copies(pair, port, expired(pair))
            got = counts[port][pair.number]
            if got != want:
                wrong.append(f"pair {pair.number} port {port}: {got} copies, expected {want}")
    if wrong:
        bench.problems.append(f"{len(wrong)} wrong copy counts: " + "; ".join(wrong[:12]))


def check_skews(bench, pairs, intended):
    off = [(pair.number, pair.skew(bench), want) for pair, want in zip(pairs, intended)
           if pair.skew(bench) != want]
    if off:
        bench.problems.append(f"stimulus missed its skew (pair, seen, intended): {off[:8]}")


def finish(bench):
    bench.check()


def emit(bench, events):
    """Queue frames at planned cycles. Each event is (cycle, port, pair)."""
    now = 0
    for cycle, port, pair in sorted(events, key=lambda event: (event[0], event[1])):
        if cycle > now:
            bench.wait(cycle - now)
            now = cycle
        pair.send(bench, port)


# Both copies with their last beats in one cycle

@pytest.mark.parametrize("mode", MODES)
def test_copies_same_cycle(aging, mode):
    bench = aging
    tag = 0x700
    setup(bench, mode)
    rng = random.Random(701)
    masks = [EDGE_MASK, 0x0A5] if mode == "prp" else [ALL_MASK, EDGE_MASK, 0x35A]
    pairs = []
    for number in range(24):
        size = rng.choice([66, 67, 68, 69, 70, 128, 129, 131, 256, 300, 700, 1514])
        sa = source_mac(0x024B46000000 | rng.getrandbits(16))
        pair = Pair(number, mode, sa, 0x4000 + number, size, rng.choice(masks), tag)
        pairs.append(pair)

        # Equal lengths at full rate from an idle port keep the two last beats in one cycle
        pair.send(bench, INTERLINK_A)
        pair.send(bench, INTERLINK_B)
        bench.sync()
        bench.wait(rng.choice([0, 3, 40]))
    bench.sync()
    bench.drain(500)
    model_dup, marks = read_all(bench)
    bench.run()

    check_skews(bench, pairs, [0] * len(pairs))
    check_copies(bench, pairs, tag)
    check_drop_dup(bench, model_dup, marks, pairs)
    check_egress_sets(bench)
    figure(f"ddt_same_cycle_pairs_{mode}", len(pairs), "pairs")
    finish(bench)


# Copies in adjacent cycles and at skews up to just inside the forget time

FORGET_SKEW = 8


@pytest.mark.parametrize("mode", MODES)
def test_copy_skews(aging, mode):
    bench = aging
    tag = 0x710
    setup(bench, mode, forget=FORGET_SKEW)
    skews = [1, 2, 3, 4, 5, 7, 12, 20, 33, 64, 100, 200, 300, (FORGET_SKEW - 1) * TICK]
    mask = EDGE_MASK if mode == "prp" else ALL_MASK
    pairs = []
    intended = []
    number = 0
    for skew in skews:
        for first in INTERLINKS:
            other = INTERLINK_A + INTERLINK_B - first
            pair = Pair(number, mode, source_mac(0x024B46710000 | number), 0x100 + number,
                        96 + 4 * number + number % 4, mask, tag)
            pair.send(bench, first)
            bench.wait(skew)
            pair.send(bench, other)
            bench.sync()
            bench.wait(60)
            pairs.append(pair)
            intended.append(skew)
            number += 1
    bench.drain(500)
    model_dup, marks = read_all(bench)
    bench.run()

    check_skews(bench, pairs, intended)
    check_copies(bench, pairs, tag)
    check_drop_dup(bench, model_dup, marks, pairs)
    check_egress_sets(bench)
    figure(f"ddt_skew_max_{mode}", max(pair.skew(bench) or 0 for pair in pairs), "cycles")
    finish(bench)


# Sequence number wrap from one source

@pytest.mark.parametrize("mode", MODES)
def test_sequence_wrap(aging, mode):
    bench = aging
    tag = 0x720
    setup(bench, mode)
    mask = EDGE_MASK if mode == "prp" else ALL_MASK
    pairs = []

    # All A copies first, so the entries of 0xFFFF and 0 are live together
    wrap = [0xFFFE, 0xFFFF, 0x0000, 0x0001]
    for seq in wrap:
        pairs.append(Pair(len(pairs), mode, source_mac(0x024B46720001), seq, 100, mask, tag))
    for pair in pairs:
        pair.send(bench, INTERLINK_A)
    bench.sync()
    bench.wait(20)
    for pair in pairs:
        pair.send(bench, INTERLINK_B)
    bench.sync()
    bench.drain(300)
    phases = [(read_drop_dup(bench), len(pairs))]

    # Copies in one cycle across the wrap
    for seq in wrap:
        pair = Pair(len(pairs), mode, source_mac(0x024B46720002), seq, 80, mask, tag)
        pairs.append(pair)
        pair.send(bench, INTERLINK_B)
        pair.send(bench, INTERLINK_A)
    bench.sync()
    bench.drain(300)
    phases.append((read_drop_dup(bench), len(pairs)))

    # All B copies first, in reverse order
    group = [Pair(len(pairs) + index, mode, source_mac(0x024B46720003), seq, 120, mask, tag)
             for index, seq in enumerate(reversed(wrap))]
    pairs.extend(group)
    for pair in group:
        pair.send(bench, INTERLINK_B)
    bench.sync()
    for pair in group:
        pair.send(bench, INTERLINK_A)
    bench.sync()
    bench.drain(500)
    phases.append((read_all(bench), len(pairs)))
    bench.run()

    check_copies(bench, pairs, tag)
    for (model_dup, marks), count in phases:
        check_drop_dup(bench, model_dup, marks, pairs[:count])
    check_egress_sets(bench)
    finish(bench)


# Expiry after DDT_FORGET ticks

FORGET_EXPIRY = 8


@pytest.mark.parametrize("mode", MODES)
def test_expiry(aging, mode):
    bench = aging
    tag = 0x730
    setup(bench, mode, forget=FORGET_EXPIRY, settle_ticks=True)
    inside = (FORGET_EXPIRY - 1) * TICK
    beyond = (FORGET_EXPIRY + 2) * TICK
    plans = [
        ((INTERLINK_A, 0), (INTERLINK_B, inside)),
        ((INTERLINK_A, 0), (INTERLINK_B, beyond)),
        ((INTERLINK_B, 0), (INTERLINK_A, inside)),
        ((INTERLINK_B, 0), (INTERLINK_A, beyond)),
    ]

    # A copy that is discarded must not renew the entry. PRP removes an entry once both LANs
    # were seen, so its discarded copy repeats LAN A.
    if mode == "prp":
        plans.append(((INTERLINK_A, 0), (INTERLINK_A, inside), (INTERLINK_B, beyond)))
    else:
        plans.append(((INTERLINK_A, 0), (INTERLINK_B, inside), (INTERLINK_A, beyond)))
    pairs = []
    for number, plan in enumerate(plans):
        pair = Pair(number, mode, source_mac(0x024B46730000 | number), 0x7300 + number,
                    100 + number, EDGE_MASK, tag)
        pairs.append(pair)
        now = 0
        for port, cycle in plan:
            if cycle > now:
                bench.wait(cycle - now)
                now = cycle
            pair.send(bench, port)
        bench.sync()
        bench.wait(200)
    bench.drain(500)
    model_dup, marks = read_all(bench)
    bench.run()

    for pair, plan in zip(pairs, plans):
        for later, (_, cycle) in enumerate(plan[1:], 1):
            if pair.skew(bench, later) != cycle:
                bench.problems.append(f"pair {pair.number}: copy {later} came "
                                      f"{pair.skew(bench, later)} cycles after the first, "
                                      f"planned {cycle}")
    check_copies(bench, pairs, tag, expired=lambda pair: plans[pair.number][-1][1] == beyond)
    check_drop_dup(bench, model_dup, marks, pairs)
    check_egress_sets(bench)
    finish(bench)


# Many sources, both copies each, random skew inside the forget time

FORGET_MANY = 40
MANY_PAIRS = 320
MANY_SPACING = 170


def many_sources(rng):
    """Random sources, a group sending lockstep sequence numbers, and a group whose
    addresses differ from one base in a single bit."""
    def unicast(value):
        return (value & ~(1 << 40)) | 1 << 41

    randoms = [[source_mac(unicast(rng.getrandbits(48))), rng.getrandbits(16)]
               for _ in range(6)]
    lockstep = [source_mac(unicast(rng.getrandbits(48))) for _ in range(4)]
    base = unicast(rng.getrandbits(48))
    one_bit = [source_mac(base)] + [source_mac(base ^ 1 << bit)
                                   for bit in (0, 1, 7, 8, 15, 16, 23, 24, 31, 32, 39, 47)]
    return randoms, lockstep, one_bit


@pytest.mark.parametrize("mode", MODES)
def test_many_sources(aging, mode):
    bench = aging
    tag = 0x740
    setup(bench, mode, forget=FORGET_MANY, pace="line")
    rng = random.Random(741 if mode == "prp" else 742)
    masks = [EDGE_MASK, 0x0F0, 0x03C] if mode == "prp" else [ALL_MASK, EDGE_MASK, 0x30F, 0x0F0]
    randoms, lockstep, one_bit = many_sources(rng)
    group_seq = {"lockstep": rng.getrandbits(16), "one_bit": 0xFFF0}
    longest = (FORGET_MANY - 6) * TICK

    # Draw keys
    keys = []
    while len(keys) < MANY_PAIRS:
        kind = rng.choice(["random", "random", "lockstep", "one_bit"])
        if kind == "random":
            source = rng.choice(randoms)
            keys.append((source[0], source[1]))
            source[1] = (source[1] + 1) & 0xFFFF
        else:
            group = lockstep if kind == "lockstep" else one_bit
            for sa in group:
                keys.append((sa, group_seq[kind]))
            group_seq[kind] = (group_seq[kind] + 1) & 0xFFFF
    keys = keys[:MANY_PAIRS]

    # Plan both copies
    pairs = []
    events = []
    for number, (sa, seq) in enumerate(keys):
        first = rng.choice(INTERLINKS)
        pair = Pair(number, mode, sa, seq, rng.randint(66, 200), rng.choice(masks), tag)
        pairs.append(pair)
        start = number * MANY_SPACING + rng.randint(0, MANY_SPACING // 2)
        skew = rng.randint(0, 3) if rng.random() < 0.25 else rng.randint(4, longest)
        events.append((start, first, pair))
        events.append((start + skew, INTERLINK_A + INTERLINK_B - first, pair))
    emit(bench, events)
    bench.sync()
    bench.drain(1000)
    model_dup, marks = read_all(bench)
    bench.run()

    skews = [pair.skew(bench) for pair in pairs]
    outside = [(pair.number, skew) for pair, skew in zip(pairs, skews)
               if skew is None or abs(skew) > (FORGET_MANY - 1) * TICK]
    if outside:
        bench.problems.append(f"copies left the forget time (pair, skew): {outside[:8]}")
    check_copies(bench, pairs, tag)
    check_drop_dup(bench, model_dup, marks, pairs)
    check_egress_sets(bench)
    close = sum(1 for skew in skews if skew is not None and abs(skew) < 4)
    figure(f"ddt_many_pairs_{mode}", len(pairs), "pairs")
    figure(f"ddt_many_close_pairs_{mode}", close, "pairs")
    figure(f"ddt_many_overflow_{mode}", bench.log.apb[marks["overflow"]].data, "entries")
    finish(bench)


# Second copies at the expiry boundary of many entries while the table ages

BOUNDARY_PAIRS = 200
BOUNDARY_SPACING = 60
# Planned and accepted distance from the undecided tick, in cycles
BOUNDARY_PLAN = 32
BOUNDARY_MARGIN = 16
# DDT_TICK 38 with DDT_FORGET 200 is the shortest tick the registers accept for that forget
# time, so the sweep only just removes an expired entry before its stamp wraps. Late copies
# of those entries, up to 300 ticks after the first, must still be new.
BOUNDARY_SETTINGS = {"forget16": (TICK, 16, False), "forget200": (38, 200, True)}


@pytest.mark.parametrize("setting", sorted(BOUNDARY_SETTINGS))
@pytest.mark.parametrize("mode", MODES)
def test_expiry_boundary(aging, mode, setting):
    bench = aging
    tick, forget, late = BOUNDARY_SETTINGS[setting]
    tag = 0x750
    setup(bench, mode, tick=tick, forget=forget, settle_ticks=True)
    rng = random.Random((751 if mode == "prp" else 752) + forget)
    masks = [EDGE_MASK] if mode == "prp" else [ALL_MASK, EDGE_MASK]
    live_end = forget * tick
    expired_start = (forget + 1) * tick
    zones = [(live_end - tick, live_end - BOUNDARY_PLAN),
             (expired_start + BOUNDARY_PLAN, expired_start + tick)]
    if late:
        zones.append(((forget + 3) * tick, 300 * tick))
    busy = {port: [] for port in INTERLINKS}

    def free(port, start, beats):
        return all(start + beats + 4 <= low or high + 4 <= start for low, high in busy[port])

    # Place every copy on an idle port so that no queueing moves it toward the boundary
    pairs = []
    events = []
    start = 0
    for number in range(BOUNDARY_PAIRS):
        size = rng.randint(66, 130)
        beats = -(-size // 4)
        first = rng.choice(INTERLINKS)
        other = INTERLINK_A + INTERLINK_B - first
        start += rng.randint(BOUNDARY_SPACING // 2, BOUNDARY_SPACING * 3 // 2)
        while True:
            choices = [rng.randint(*rng.choice(zones)) for _ in range(8)]
            fitting = [skew for skew in choices
                       if free(first, start, beats) and free(other, start + skew, beats)]
            if fitting:
                break
            start += 8
        skew = fitting[0]
        busy[first].append((start, start + beats))
        busy[other].append((start + skew, start + skew + beats))
        pair = Pair(number, mode, source_mac(0x024B46750000 | number), rng.getrandbits(16),
                    size, rng.choice(masks), tag)
        pairs.append(pair)
        events.append((start, first, pair))
        events.append((start + skew, other, pair))
    emit(bench, events)
    bench.sync()
    bench.drain(1000)
    model_dup, marks = read_all(bench)
    bench.run()

    skews = {pair.number: pair.skew(bench) for pair in pairs}
    undecided = [(number, skew) for number, skew in skews.items()
                 if skew is None
                 or live_end - BOUNDARY_MARGIN < skew < expired_start + BOUNDARY_MARGIN]
    if undecided:
        bench.problems.append(f"copies too close to the deciding tick (pair, skew): "
                              f"{undecided[:8]}")
    beyond = {number for number, skew in skews.items()
              if skew is not None and skew >= expired_start + BOUNDARY_MARGIN}
    check_copies(bench, pairs, tag, expired=lambda pair: pair.number in beyond)
    check_drop_dup(bench, model_dup, marks, pairs)
    check_egress_sets(bench)
    figure(f"ddt_boundary_expired_{mode}_{setting}", len(beyond), "pairs")
    figure(f"ddt_boundary_live_{mode}_{setting}", len(pairs) - len(beyond), "pairs")
    finish(bench)


# A lossless frame ending while a best-effort copy waits for its table slot

@pytest.mark.parametrize("pacing", ["full", "mac"])
@pytest.mark.parametrize("mode", MODES)
def test_lossless_passes_waiting_lookup(bench, mode, pacing):
    # A best-effort copy on interlink A and a GOOSE frame on edge port 0 start together, the
    # GOOSE frame 2 to 14 bytes longer, so its descriptor reaches the pipeline in the cycles
    # in which the copy's lookup may still wait for a table slot. The GOOSE frame goes to idle
    # port 5 within the latency limit. That it enters the pipeline ahead of the waiting copy
    # is checked by the frame pipeline's assertions, not here. The pacing sets the ingress MACs.
    tag = 0x780
    bench.cfg(rm.RED_CTRL, MODE_VALUE[mode])
    bench.cfg(rm.HOLDOFF, 0)
    bench.pace_all(PACINGS[pacing][0])
    bench.wait(400)
    cases = []
    for number in range(28):
        size = 200 + 64 * (number % 4)
        extra = 2 + 2 * (number // 4)
        sa = source_mac(0x024B46780000 | number)
        copy = copies(mode, sa, 0x5000 + number, size, number, tag)[0]
        goose = goose_like(size + extra, 0, number, tag + 1)
        bench.tx(INTERLINK_A, copy, 1 << 3)
        index = len(bench.stim.frames[0])
        bench.tx(0, goose, 1 << 5)
        cases.append((index, goose))
        bench.sync()
        bench.drain(100)
    bench.settle()
    bench.run()
    bench.check_pacing(pacing)

    out = sent_frames(bench.log, 5)
    latencies = []
    for position, (index, goose) in enumerate(cases):
        arrival = bench.log.completed(0, index)
        if arrival is None or position >= len(out) or out[position].data != goose:
            bench.problems.append(f"GOOSE {position} not delivered in order on port 5")
            continue
        latencies.append(out[position].first - arrival.last)
    worst = max(latencies, default=-1)
    if worst > LATENCY_LIMIT:
        bench.problems.append(Miss("latency", f"GOOSE latency up to {worst} cycles behind "
                                              f"waiting lookups"))
    name = f"ddt_lossless_beside_lookup_{mode}" + ("" if pacing == "full" else f"_{pacing}")
    figure(f"{name}_max", worst, "cycles")
    figure(f"{name}_min", min(latencies, default=-1), "cycles")
    bench.finish()


# Keys that share their four candidate sets

TABLE_POLYS = (0x1021, 0x8005, 0x3D65, 0x8BB7)
TABLE_SETS = 256
SET_WAYS = 16
STASH_ENTRIES = 32
# Key bits 56 and 57 are the group and local bits of the SA; shared-set keys keep them
SA_FLAG_BITS = (56, 57)


def table_sets(key):
    """Candidate set in each sub-table of the key {SA, seq}: CRC-16, key bit 63 first."""
    sets = []
    for poly in TABLE_POLYS:
        value = key << 16
        divisor = 1 << 16 | poly
        for bit in range(79, 15, -1):
            if value >> bit & 1:
                value ^= divisor << (bit - 16)
        sets.append(value & (TABLE_SETS - 1))
    return tuple(sets)


def _key_image(key):
    image = 0
    for index, value in enumerate(table_sets(key)):
        image |= value << (8 * index)
    for index, bit in enumerate(SA_FLAG_BITS):
        image |= (key >> bit & 1) << (32 + index)
    return image


def shared_set_basis():
    """Key differences that change neither the candidate sets nor the SA flag bits. The hashes
    are linear, so this is the null space of the map solved over GF(2)."""
    pivots = {}
    basis = []
    for bit in range(64):
        image, comb = _key_image(1 << bit), 1 << bit
        while image:
            low = (image & -image).bit_length() - 1
            if low not in pivots:
                pivots[low] = (image, comb)
                break
            image ^= pivots[low][0]
            comb ^= pivots[low][1]
        if not image:
            basis.append(comb)
    return basis


def shared_set_keys(base, count, rng):
    """count distinct (SA, seq) keys, base first, all with the candidate sets of base."""
    basis = shared_set_basis()
    keys = [base]
    while len(keys) < count:
        key = base
        for vector in basis:
            if rng.getrandbits(1):
                key ^= vector
        if key not in keys:
            keys.append(key)
    assert all(table_sets(key) == table_sets(base) for key in keys)
    return [(source_mac(key >> 16), key & 0xFFFF) for key in keys]


def other_keys(avoid, count, rng, high=0x024B46000000):
    """Keys of random unicast sources with no candidate set in common with the key avoid."""
    sets = table_sets(avoid)
    keys = []
    while len(keys) < count:
        key = (high | rng.getrandbits(24)) << 16 | rng.getrandbits(16)
        if all(mine != theirs for mine, theirs in zip(table_sets(key), sets)):
            keys.append((source_mac(key >> 16), key & 0xFFFF))
    return keys


def most_live(spans):
    """Most entries alive at once, from (start, end) spans."""
    edges = sorted([(start, 1) for start, _ in spans] + [(end, -1) for _, end in spans])
    live = most = 0
    for _, step in edges:
        live += step
        most = max(most, live)
    return most


def read_value(bench, mark):
    return bench.log.apb[mark].data


# Both copies of keys that share one row in every sub-table, a step apart, while entries expire
# and the sweep clears them. Lone copies in PRP keep the row filled, so later keys reach the
# stash. The plan keeps fewer keys alive than the sets and the stash hold.

SHARED_STEPS = 90
SHARED_STEP = 60
SHARED_FORGET = 20


@pytest.mark.parametrize("mode", MODES)
def test_copies_shared_row(aging, mode):
    bench = aging
    tag = 0x790
    setup(bench, mode, forget=SHARED_FORGET, settle_ticks=True)
    rng = random.Random(791 if mode == "prp" else 792)
    base = (0x024B46790000 | rng.getrandbits(16)) << 16 | rng.getrandbits(16)
    keys = shared_set_keys(base, 2 * SHARED_STEPS, rng)
    masks = [EDGE_MASK, 0x0F0] if mode == "prp" else [ALL_MASK, EDGE_MASK, 0x30F]
    lifetime = (SHARED_FORGET + 2) * TICK

    pairs = []
    lones = []
    intended = []
    events = []
    spans = []
    for step in range(SHARED_STEPS):
        start = step * SHARED_STEP
        sa, seq = keys[step]
        size = rng.randint(66, 80)
        pair = Pair(step, mode, sa, seq, size, rng.choice(masks), tag)
        first = rng.choice(INTERLINKS)
        skew = step % 4
        events.append((start, first, pair))
        events.append((start + skew, INTERLINK_A + INTERLINK_B - first, pair))
        pairs.append(pair)
        intended.append(skew)
        spans.append((start, start + (skew if mode == "prp" else lifetime)))
        if mode == "prp":
            sa, seq = keys[SHARED_STEPS + step]
            lone = Pair(SHARED_STEPS + step, mode, sa, seq, size, EDGE_MASK, tag)
            events.append((start + 30, rng.choice(INTERLINKS), lone))
            lones.append(lone)
            spans.append((start + 30, start + 30 + lifetime))
    peak = most_live(spans)
    assert SET_WAYS < peak < SET_WAYS + STASH_ENTRIES, f"plan keeps {peak} keys alive"

    # The stash is read once the row has been full for a while
    half = SHARED_STEPS // 2 * SHARED_STEP - 5
    stash_mark = None
    now = 0
    for cycle, port, pair in sorted(events, key=lambda event: (event[0], event[1])):
        if stash_mark is None and cycle >= half:
            bench.wait(half - now)
            now = half
            bench.rd(rm.DDT_STATUS, check=False)
            stash_mark = len(bench.apb) - 1
        if cycle > now:
            bench.wait(cycle - now)
            now = cycle
        pair.send(bench, port)
    bench.sync()
    bench.drain(1000)
    model_dup, marks = read_all(bench)
    bench.wait(lifetime + 4 * 2048)
    bench.rd(rm.DDT_STATUS, check=False)
    empty_mark = len(bench.apb) - 1
    bench.run()

    check_skews(bench, pairs, intended)
    check_copies(bench, pairs + lones, tag)
    check_drop_dup(bench, model_dup, marks, pairs)
    check_egress_sets(bench)
    overflow = read_value(bench, marks["overflow"])
    stash = read_value(bench, stash_mark)
    if overflow != 0:
        bench.problems.append(f"DDT_OVERFLOW {overflow} with at most {peak} keys alive")
    if stash == 0:
        bench.problems.append("the shared row never reached the stash")
    if read_value(bench, empty_mark) != 0:
        bench.problems.append(f"STASH_USED {read_value(bench, empty_mark)} after every entry "
                              f"expired")
    figure(f"ddt_shared_row_peak_{mode}", peak, "keys")
    figure(f"ddt_shared_row_stash_{mode}", stash, "entries")
    finish(bench)


# Reset while both interlinks carry redundant traffic. Before the reset keys that share one row
# fill the sets and part of the stash. After it the table is empty: every key is new again, the
# stash fills to the same level and no overflow is counted.

RESET_FAMILY = 30
RESET_OTHERS = 16
RESET_TAIL = 12


@pytest.mark.parametrize("beats", [2, 7, 13])
@pytest.mark.parametrize("mode", MODES)
def test_reset_redundant(aging, mode, beats):
    bench = aging
    tag, tag_after = 0x7A0, 0x7A8
    rng = random.Random(0x7A0 + 16 * beats + (mode == "hsr"))
    base = (0x024B467A0000 | rng.getrandbits(16)) << 16 | rng.getrandbits(16)
    family = shared_set_keys(base, RESET_FAMILY, rng)
    others = other_keys(base, RESET_OTHERS + RESET_TAIL, rng)
    mask = EDGE_MASK if mode == "prp" else ALL_MASK

    def configure():
        bench.cfg(rm.RED_CTRL, MODE_VALUE[mode])
        bench.cfg(rm.HOLDOFF, 0)
        for port in INTERLINKS:
            bench.pace(port, "full")

    def load(number_base, payload):
        """The family first, one copy each in PRP and both in HSR, then pairs of other keys.
        Returns the pairs whose copies all went."""
        sent = []
        for index, (sa, seq) in enumerate(family):
            pair = Pair(number_base + index, mode, sa, seq, 100, mask, payload)
            pair.send(bench, INTERLINK_A)
            if mode == "hsr":
                pair.send(bench, INTERLINK_B)
            bench.sync()
            bench.wait(10)
            sent.append(pair)
        for index, (sa, seq) in enumerate(others[:RESET_OTHERS]):
            pair = Pair(number_base + RESET_FAMILY + index, mode, sa, seq, 100, mask, payload)
            pair.send(bench, INTERLINK_B)
            pair.send(bench, INTERLINK_A)
            bench.sync()
            bench.wait(index % 4)
            sent.append(pair)
        return sent

    configure()
    bench.wait(400)
    before = load(0, tag)
    bench.sync()
    bench.drain(300)
    bench.rd(rm.DDT_STATUS, check=False)
    before_mark = len(bench.apb) - 1

    # pairs back to back on both interlinks, and the reset inside one of them
    tail = []
    for index, (sa, seq) in enumerate(others[RESET_OTHERS:]):
        pair = Pair(0x100 + index, mode, sa, seq, 100, mask, tag)
        pair.send(bench, INTERLINK_A)
        pair.send(bench, INTERLINK_B)
        tail.append(pair)
    bench.wait(4 * 25)
    bench.stim.beat(INTERLINK_A, beats)
    bench.stim.reset(10)
    bench.apb.append(("act", lambda model: model.reset(), None, None))
    configure()
    bench.wait(400)
    bench.rd(rm.DDT_STATUS, check=False)
    after_mark = len(bench.apb) - 1
    bench.sync()
    bench.drain(300)

    after = load(0x200, tag_after)
    bench.sync()
    bench.drain(500)
    bench.rd(rm.DDT_STATUS, check=False)
    refill_mark = len(bench.apb) - 1
    model_dup, marks = read_all(bench)
    bench.rd(rm.IRQ_STATUS)
    bench.stim.end()
    log = sim.run(bench.stim, bench.name, seed=bench.seed)
    bench.log = log

    reset = log.resets[1]
    cut = bench.replay_after_reset(reset)

    problems = list(bench.problems) + sim.check_aborts(log)
    problems += sim.compare_egress(bench.model, log, (reset.last, 1 << 62))
    counts = delivered(log, tag_after)
    for pair in after:
        for port in range(rm.NUM_PORTS):
            want = expected_copies(pair, port)
            if counts[port][pair.number] != want:
                problems.append(f"key {pair.number - 0x200} after the reset: port {port} sent "
                                f"{counts[port][pair.number]} copies, expected {want}")
    stash_level = RESET_FAMILY - SET_WAYS
    seen = {name: read_value(bench, mark) for name, mark in
            (("before", before_mark), ("after", after_mark), ("refill", refill_mark))}
    if seen != {"before": stash_level, "after": 0, "refill": stash_level}:
        problems.append(f"STASH_USED {seen}, expected {stash_level}, 0, {stash_level}")
    if read_value(bench, marks["overflow"]) != 0:
        problems.append(f"DDT_OVERFLOW {read_value(bench, marks['overflow'])} after the reset")
    bench.problems = []
    late = [pair for pair in tail
            if all((bench.last(frame) or 0) > reset.last for frame in pair.sent)]
    check_drop_dup(bench, model_dup, marks, late + after[RESET_FAMILY:])
    problems += bench.problems
    if len(before) != RESET_FAMILY + RESET_OTHERS:
        problems.append("load before the reset incomplete")
    figure(f"ddt_reset_cut_frames_{mode}_{beats}", len(cut), "frames")
    assert not problems, f"{bench.name}:\n" + "\n".join(problems[:40])
