# Lossless edge frames that wait for own post credits in HSR mode, against the model

from bisect import bisect_left
from itertools import accumulate

import pytest

import frames
import kf_regmap as rm
from conftest import Miss
from test_own_load import (EDGE, INTERLINK_A, INTERLINK_B, INTERLINKS, PATH_ID, TO_RING,
                           egress_problems, final_reads, mac_text, own_frame, peer_copies,
                           read_problems)
from test_targets import LATENCY_LIMIT, figure, goose_like

CREDIT_TAG = 0x0F8
ROUND_CYCLES = 15


def start_hsr(bench):
    bench.cfg(rm.RED_CTRL, rm.MODE_HSR)
    bench.cfg(rm.HOLDOFF, 0)
    bench.pace_all("full")
    bench.wait(400)


def arrivals(log):
    return {(record.port, record.index): record for record in log.txq}


def departure(log, port, data, padded=False):
    """The one copy of data that left egress port port, or None. With padded, the copy
    may carry zero padding up to the minimum size."""
    def same(sent):
        if padded and len(data) < rm.MIN_LEN:
            return sent == data + bytes(rm.MIN_LEN - len(data))
        return sent == data

    found = [record for record in log.rx
             if record.port == port and not record.abort and same(record.data)]
    return found[0] if len(found) == 1 else None


def ring_numbers(log):
    """HSR sequence number of every edge frame seen on interlink A, by its data as sent.
    The tag sits right after the SA because none of these frames carries a VLAN tag."""
    numbers = {}
    for record in log.rx:
        if record.port == INTERLINK_A and not record.abort and len(record.data) >= 18:
            numbers[record.data[:12] + record.data[18:]] = int.from_bytes(record.data[16:18],
                                                                          "big")
    return numbers


def run_and_read(bench):
    """Counters after every frame has left, with DROP_DUP summed over the interlinks, as
    either copy of a peer pair may be the one discarded."""
    bench.sync()
    bench.drain()
    marks, model_dup = final_reads(bench)
    bench.run()
    bench.problems += egress_problems(bench)
    bench.problems += read_problems(bench, marks, model_dup)


def late_problem(text, latencies):
    worst = max(latencies, default=-1)
    if worst > LATENCY_LIMIT:
        return Miss("latency", f"{text} up to {worst} cycles after its last byte, limit "
                               f"{LATENCY_LIMIT}: {latencies}")
    return None


# Three GOOSE frames from three ports, each behind two frames of its port for the ring

PARK_SENDERS = (0, 1, 2)
PARK_TARGET = {0: 5, 1: 6, 2: 7}
LOAD_PORTS = (3, 4, 5, 6, 7)
QUIET_ROUNDS = 5
TAIL_ROUNDS = 6
PARK_OFFSETS = range(0, ROUND_CYCLES, 2)
PARK_CASES = [("quiet", 10), ("quiet", 14), ("quiet", 20), ("peers", 6), ("peers", 10)]
PEER_SIZE = 66
PEER_CYCLES = PEER_SIZE // 4 + 1


def send_peers(bench, trial, count):
    """Both interlinks bring the two copies of count peer frames in one cycle, back to
    back at the full stream rate, to edge ports 3 and 4 in turn. Every copy takes a table
    lookup, and lookups go ahead of posts."""
    for number in range(count):
        sa = mac_text(0x024B46ED0000 | trial << 8 | number & 0xFF)
        copies = peer_copies(rm.MODE_HSR, sa, trial << 8 | number, PEER_SIZE, number)
        for port in INTERLINKS:
            bench.tx(port, copies[port], 1 << (3 + number % 2))


@pytest.mark.parametrize("ring,load", PARK_CASES)
def test_goose_behind_parked_frames(bench, ring, load):
    """All eight edge ports send load rounds of 60-byte frames to both interlinks at the
    full stream rate, ending in one cycle, which builds a backlog of posts. Ports 0 to 2
    then stay quiet for five rounds while ports 3 to 7 keep sending, so the frames still
    waiting for credits are those of ports 3 to 7 alone. At 0 to 14 cycles into the next
    round, ports 0, 1 and 2 each send two 60-byte frames for the ring and a GOOSE frame
    to the ring and to idle port 5, 6 or 7, the three GOOSE frames ending in one cycle. Their
    frames for the ring are younger than every waiting frame, so they wait for credits,
    and each GOOSE frame needs three credits, nine in all. Every GOOSE frame must leave its
    idle port within the latency limit of its last byte in. With peers, both interlinks
    bring peer frames all the while, so the table also serves their lookups. The figures
    count, for each GOOSE frame, the frames of its port that were taken as lossless, the
    GOOSE frame among them, which is 3 when exactly two frames waited ahead of it."""
    start_hsr(bench)
    cases = []
    rounds = load + QUIET_ROUNDS + TAIL_ROUNDS
    for trial, offset in enumerate(PARK_OFFSETS):
        base = trial * 0x100
        if ring == "peers":
            send_peers(bench, trial, rounds * ROUND_CYCLES // PEER_CYCLES)
        for number in range(rounds):
            for port in LOAD_PORTS:
                bench.tx(port, own_frame(60, port, base + number), TO_RING)
        start = {port: len(bench.stim.frames[port]) for port in PARK_SENDERS}
        for number in range(load):
            for port in PARK_SENDERS:
                bench.tx(port, own_frame(60, port, base + number), TO_RING)
        bench.wait((load + QUIET_ROUNDS) * ROUND_CYCLES + offset)
        for port in PARK_SENDERS:
            for number in range(2):
                bench.tx(port, own_frame(60, port, base + 0x80 + number), TO_RING)
            goose = goose_like(60 + 4 * (trial % 2), port, base, CREDIT_TAG)
            frame = bench.tx(port, goose, 1 << PARK_TARGET[port] | TO_RING)
            cases.append((trial, port, start[port], frame, goose))
        bench.sync()
        bench.drain(300)
    run_and_read(bench)

    log = bench.log
    ended = arrivals(log)
    numbers = ring_numbers(log)

    # Highest number among the frames of ports 3 to 7 that ended before a given cycle
    loaded = sorted((record.last, numbers.get(bench.stim.frame(record.port, record.index).data,
                                              -1))
                    for record in log.txq if record.port in LOAD_PORTS)
    ends = [last for last, _ in loaded]
    highest = list(accumulate((number for _, number in loaded), max))

    latencies = []
    promoted = []
    for trial, port, start, frame, goose in cases:
        target = PARK_TARGET[port]
        out = departure(log, target, goose)
        arrival = ended.get((port, frame.index))
        if out is None or arrival is None:
            bench.problems.append(f"trial {trial}: GOOSE of port {port} not delivered once on "
                                  f"port {target}")
            continue
        latencies.append(out.first - arrival.last)

        # A frame of the port numbered after an older frame of ports 3 to 7 was taken as
        # lossless, so it still waited when the GOOSE frame made its port's head lossless.
        count = 0
        for index in range(start, frame.index + 1):
            record = ended.get((port, index))
            number = numbers.get(bench.stim.frame(port, index).data)
            if record is None or number is None:
                continue
            older = bisect_left(ends, record.last)
            count += older > 0 and highest[older - 1] > number
        promoted.append(count)
    problem = late_problem("GOOSE behind frames for the ring left its idle port", latencies)
    if problem:
        bench.problems.append(problem)
    key = f"parked_goose_{ring}_{load}"
    figure(f"{key}_max", max(latencies, default=-1), "cycles")
    figure(f"{key}_latencies", latencies, "cycles")
    figure(f"{key}_port_frames_taken_as_lossless", promoted, "frames")
    figure(f"{key}_stall_max", max(log.stall.values(), default=-1), "cycles")
    bench.check()


# A lossless frame behind a full park, with the other ports sending lossless frames or not

FILL_ROUNDS = 24
AFTER_ROUNDS = 10
LEAD_ROUNDS = 4
FULL_OFFSETS = (0, 4, 8, 12)
FULL_TARGET = 7


@pytest.mark.parametrize("lossless_rounds", [0, 2, 6, 12])
def test_goose_behind_full_park(bench, lossless_rounds):
    """All eight edge ports send 60-byte frames to both interlinks at the full stream rate,
    port 0 starting 0 to 12 cycles behind the others, so every port has more frames waiting for
    credits than its park holds and port 0's are the youngest of each round. After 24
    frames port 0 sends a GOOSE frame to idle port 7 alone, which would pass a park of
    best-effort frames but is still in the ingress port behind them. Ports 1 to 7 go on for
    ten more rounds. With lossless_rounds above 0, that many of their frames are GOOSE
    frames for the ring, starting four rounds before port 0's GOOSE frame, which makes
    their parked frames take the credits ahead of port 0's. The GOOSE frame must leave
    port 7 within the latency limit of its last byte in. A GOOSE frame held at its first
    beats with tready low gets its last byte in late, so the figures also give the time
    from the cycle in which its last beat would have come in at the full stream rate."""
    start_hsr(bench)
    senders = range(1, rm.NUM_EDGE)
    first_lossless = FILL_ROUNDS - LEAD_ROUNDS
    cases = []
    for trial, offset in enumerate(FULL_OFFSETS):
        base = trial * 0x100
        for number in range(FILL_ROUNDS + AFTER_ROUNDS):
            for port in senders:
                if first_lossless <= number < first_lossless + lossless_rounds:
                    data = goose_like(60, port, base + number, CREDIT_TAG)
                else:
                    data = own_frame(60, port, base + number)
                bench.tx(port, data, TO_RING)
        bench.wait(offset)
        for number in range(FILL_ROUNDS):
            bench.tx(0, own_frame(60, 0, base + number), TO_RING)
        goose = goose_like(60 + 4 * (trial % 2), 0, base, CREDIT_TAG)
        cases.append((trial, bench.tx(0, goose, 1 << FULL_TARGET), goose))
        bench.sync()
        bench.drain(300)
    run_and_read(bench)

    log = bench.log
    ended = arrivals(log)
    latencies = []
    held = []
    from_unheld = []
    for trial, frame, goose in cases:
        out = departure(log, FULL_TARGET, goose)
        arrival = ended.get((0, frame.index))
        if out is None or arrival is None:
            bench.problems.append(f"trial {trial}: GOOSE of port 0 not delivered once on port "
                                  f"{FULL_TARGET}")
            continue
        unheld_last = arrival.first + -(-len(goose) // 4) - 1
        latencies.append(out.first - arrival.last)
        held.append(arrival.last - unheld_last)
        from_unheld.append(out.first - unheld_last)
    problem = late_problem(f"GOOSE behind a full park left idle port {FULL_TARGET}", latencies)
    if problem:
        bench.problems.append(problem)
    key = f"full_park_goose_lossless{lossless_rounds}"
    figure(f"{key}_max", max(latencies, default=-1), "cycles")
    figure(f"{key}_latencies", latencies, "cycles")
    figure(f"{key}_held_in_frame", held, "cycles")
    figure(f"{key}_from_unheld_last_beat", from_unheld, "cycles")
    figure(f"{key}_stall_port0", log.stall.get(0, -1), "cycles")
    figure(f"{key}_stall_max", max(log.stall.values(), default=-1), "cycles")
    bench.check()


# A GOOSE frame for the ring behind seven promoted park heads

def interlink_numbers(log, port):
    """HSR sequence number of every untagged edge frame seen on an interlink, by its data
    as sent."""
    numbers = {}
    for record in log.rx:
        if record.port == port and not record.abort and len(record.data) >= 18:
            numbers[record.data[:12] + record.data[18:]] = int.from_bytes(record.data[16:18],
                                                                          "big")
    return numbers


def read_seq(bench):
    """Read NODE_SEQ unchecked and return the mark of the read."""
    bench.rd(rm.NODE_SEQ, check=False)
    return len(bench.apb) - 1


def after_read(number, read):
    """Whether a frame numbered number took its number at or after a read of NODE_SEQ."""
    return number >= 0 and (number - read) & 0xFFFF < 0x8000


HEAD_SENDERS = range(7)
HEAD_LOADS = (20, 24, 28, 32)
HEAD_GOOSE_SIZE = 300
HEAD_GOOSE_TARGET = 7
X_PORT = 7
X_TARGET = 1
X_LEAD = 6
PEER_PORTS = (3, 4)
PEER_TAIL = 12


def send_peer_run(bench, trial, first, count):
    """60-byte peer frames on interlink B alone, back to back, so one every 15 cycles, to
    edge ports 3 and 4 in turn. Each takes a table lookup."""
    for number in range(first, first + count):
        sa = mac_text(0x024B46EE0000 | trial << 8 | number)
        copy = peer_copies(rm.MODE_HSR, sa, trial << 8 | number, 60, number)[INTERLINK_B]
        bench.tx(INTERLINK_B, copy, 1 << PEER_PORTS[number % 2])


@pytest.mark.parametrize("ring", ["quiet", "peers"])
def test_goose_behind_promoted_heads(bench, ring):
    """Ports 0 to 6 send 20 to 32 rounds of 60-byte frames to interlink B at the full stream
    rate, which fills the post queue and leaves frames parked on every one of them. Once
    the ports have taken every beat, each of them sends a 300-byte GOOSE frame to edge port
    7, and 6 cycles later port 7 sends a 60-byte GOOSE frame X to interlink A and idle port
    1, with nothing of its own ahead. X ends while the GOOSE frames of ports 0 to 6 are
    past their EtherType, so their park heads are promoted, and X needs a credit of its
    own. X must leave port 1 within the latency limit of its last byte in. With peers,
    interlink B brings a peer frame every 15 cycles, whose lookups go ahead of the posts.
    NODE_SEQ is read at X's last beat. Every sender must still have a frame without its
    number then, or the run misses its case. The figures count the frames of each sender
    without a number at the read, the frames numbered between the read and X, and the
    frames of each sender numbered after X."""
    start_hsr(bench)
    cases = []
    for trial, rounds in enumerate(HEAD_LOADS):
        base = trial * 0x100
        if ring == "peers":
            send_peer_run(bench, trial, 0, rounds)
        for number in range(rounds):
            for port in HEAD_SENDERS:
                bench.tx(port, own_frame(60, port, base + number), 1 << INTERLINK_B)
        bench.sync()

        if ring == "peers":
            send_peer_run(bench, trial, rounds, PEER_TAIL)
        gooses = [bench.tx(port, goose_like(HEAD_GOOSE_SIZE, port, base, CREDIT_TAG),
                           1 << HEAD_GOOSE_TARGET) for port in HEAD_SENDERS]
        bench.wait(X_LEAD)
        goose = goose_like(60, X_PORT, base, CREDIT_TAG)
        frame = bench.tx(X_PORT, goose, 1 << INTERLINK_A | 1 << X_TARGET)
        bench.stim.beat(X_PORT, len(goose) // 4)
        cases.append((trial, rounds, gooses, frame, goose, read_seq(bench)))
        bench.sync()
        bench.drain(300)
    run_and_read(bench)

    log = bench.log
    ended = arrivals(log)
    numbers_a = interlink_numbers(log, INTERLINK_A)
    numbers_b = interlink_numbers(log, INTERLINK_B)
    latencies = []
    read_lag = []
    taken_ahead = []
    waiting_at_end = []
    waiting_after = []
    gooses_in = []
    for trial, rounds, gooses, frame, goose, mark in cases:
        out = departure(log, X_TARGET, goose)
        arrival = ended.get((X_PORT, frame.index))
        number = numbers_a.get(goose)
        if out is None or arrival is None or number is None:
            bench.problems.append(f"trial {trial}: X not delivered once on port {X_TARGET} "
                                  f"and interlink A")
            continue
        latencies.append(out.first - arrival.last)

        # Case: every sender still waits for a number at X's last beat, its GOOSE frame
        # coming in
        read = log.apb[mark]
        read_lag.append(read.cycle - arrival.last)
        taken_ahead.append((number - read.data) & 0xFFFF)
        base = trial * 0x100
        unnumbered = []
        after = []
        for port in HEAD_SENDERS:
            own = [numbers_b.get(own_frame(60, port, base + index), -1)
                   for index in range(rounds)]
            unnumbered.append(sum(after_read(value, read.data) for value in own))
            after.append(sum(after_read(value, number) for value in own))
        waiting_at_end.append(unnumbered)
        waiting_after.append(after)
        spans = [ended[(port, sent.index)] for port, sent in zip(HEAD_SENDERS, gooses)]
        coming = sum(span.first < arrival.last < span.last for span in spans)
        gooses_in.append(coming)
        if min(unnumbered) == 0 or coming < len(HEAD_SENDERS):
            bench.problems.append(f"trial {trial}: case missed, frames of each sender "
                                  f"numbered after X's last beat {unnumbered}, GOOSE frames "
                                  f"coming in {coming}")
    problem = late_problem("GOOSE for the ring behind promoted park heads left idle port "
                           f"{X_TARGET}", latencies)
    if problem:
        bench.problems.append(problem)
    key = f"promoted_heads_{ring}"
    figure(f"{key}_max", max(latencies, default=-1), "cycles")
    figure(f"{key}_latencies", latencies, "cycles")
    figure(f"{key}_seq_read_after_last_byte", read_lag, "cycles")
    figure(f"{key}_sender_frames_unnumbered_at_read", waiting_at_end, "frames")
    figure(f"{key}_numbered_between_read_and_x", taken_ahead, "frames")
    figure(f"{key}_sender_frames_numbered_after_x", waiting_after, "frames")
    figure(f"{key}_sender_gooses_coming_in_at_x_end", gooses_in, "ports")
    figure(f"{key}_stall_senders", [log.stall.get(port, -1) for port in HEAD_SENDERS],
           "cycles")
    bench.check()


# An interlink GOOSE frame behind a best-effort lookup while the edge ports are promoted

BEHIND_LOAD = 17
BEHIND_EDGE = 6
BEHIND_TARGETS = (2, 3, 4, 5, 6, 7)
B_TARGET = 0
G_TARGET = 1
B_OFFSETS = (70, 74, 77, 80, 86, 92)


def hsr_from_ring(data, seq):
    return frames.with_hsr(data, seq, PATH_ID[INTERLINK_A])


@pytest.mark.parametrize("offset", B_OFFSETS)
def test_interlink_goose_behind_promoted_ports(bench, offset):
    """All eight edge ports send 17 rounds of 60-byte frames to interlink B at the full
    stream rate, then six 60-byte best-effort frames and a GOOSE frame to edge ports 2 to
    7. The posts outrun the table, so each port's last frame for the ring waits for a
    credit at its park head with the edge frames behind it, and the GOOSE frames flag
    every edge port. Interlink A sends a 60-byte best-effort HSR frame B to idle port 0
    and right behind it a 60-byte HSR GOOSE frame G to idle port 1, B starting offset
    cycles after the load, 4 to 26 cycles before the GOOSE frames start. G must leave port
    1 within the latency limit of its last byte in, and B and G must each leave once.
    NODE_SEQ is read at B's last beat, and some edge port must still have its last frame
    for the ring without a number then, or the run misses its case."""
    start_hsr(bench)
    cases = []
    for trial in range(2):
        base = trial * 0x100
        for number in range(BEHIND_LOAD):
            for port in EDGE:
                bench.tx(port, own_frame(60, port, base + number), 1 << INTERLINK_B)
        gooses = []
        for port in EDGE:
            for number in range(BEHIND_EDGE):
                target = BEHIND_TARGETS[(port + number) % len(BEHIND_TARGETS)]
                bench.tx(port, frames.plain(60, port, base + number, tag=CREDIT_TAG),
                         1 << target)
            target = BEHIND_TARGETS[(port + BEHIND_EDGE) % len(BEHIND_TARGETS)]
            gooses.append(bench.tx(port, goose_like(60, port, base, CREDIT_TAG), 1 << target))
        bench.wait(BEHIND_LOAD * ROUND_CYCLES + offset)

        best = hsr_from_ring(frames.plain(54, INTERLINK_A, base + 1, tag=CREDIT_TAG),
                             2 * trial)
        goose = hsr_from_ring(goose_like(54, INTERLINK_A, base + 2, CREDIT_TAG), 2 * trial + 1)
        first = bench.tx(INTERLINK_A, best, 1 << B_TARGET)
        second = bench.tx(INTERLINK_A, goose, 1 << G_TARGET)
        bench.stim.beat(INTERLINK_A, len(best) // 4)
        cases.append((trial, gooses, first, second, best, goose, read_seq(bench)))
        bench.sync()
        bench.drain(300)
    run_and_read(bench)

    log = bench.log
    ended = arrivals(log)
    numbers = interlink_numbers(log, INTERLINK_B)
    latencies = []
    best_waits = []
    heads_waiting = []
    gooses_started = []
    for trial, gooses, first, second, best, goose, mark in cases:
        base = trial * 0x100
        out_best = departure(log, B_TARGET, best[:12] + best[18:], padded=True)
        out_goose = departure(log, G_TARGET, goose[:12] + goose[18:], padded=True)
        in_best = ended.get((INTERLINK_A, first.index))
        in_goose = ended.get((INTERLINK_A, second.index))
        if None in (out_best, out_goose, in_best, in_goose):
            bench.problems.append(f"trial {trial}: B or G not delivered once")
            continue
        latencies.append(out_goose.first - in_goose.last)
        best_waits.append(out_best.first - in_best.last)

        # Case: edge ports still wait for a credit at B's last beat
        read = log.apb[mark].data
        last = [numbers.get(own_frame(60, port, base + BEHIND_LOAD - 1), -1) for port in EDGE]
        heads_waiting.append(sum(after_read(value, read) for value in last))
        gooses_started.append(sum(ended[(port, sent.index)].first < in_best.last
                                  for port, sent in zip(EDGE, gooses)))
        if heads_waiting[-1] == 0:
            bench.problems.append(f"trial {trial}: case missed, every edge port had its "
                                  f"last frame for the ring numbered before B's last beat")
    problem = late_problem("interlink GOOSE behind a best-effort lookup left idle port "
                           f"{G_TARGET}", latencies)
    if problem:
        bench.problems.append(problem)
    key = f"interlink_goose_promoted_{offset}"
    figure(f"{key}_max", max(latencies, default=-1), "cycles")
    figure(f"{key}_latencies", latencies, "cycles")
    figure(f"{key}_b_out_after_last_byte", best_waits, "cycles")
    figure(f"{key}_ports_waiting_for_credit_at_b_end", heads_waiting, "ports")
    figure(f"{key}_edge_gooses_started_at_b_end", gooses_started, "ports")
    figure(f"{key}_stall_max", max(log.stall.get(port, -1) for port in EDGE), "cycles")
    bench.check()
