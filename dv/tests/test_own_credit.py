# Lossless edge frames that wait for own post credits in HSR mode, against the model

from bisect import bisect_left
from itertools import accumulate

import pytest

import kf_regmap as rm
from conftest import Miss
from test_own_load import (INTERLINK_A, INTERLINKS, TO_RING, egress_problems, final_reads,
                           mac_text, own_frame, peer_copies, read_problems)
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


def departure(log, port, data):
    """The one copy of data that left egress port port, or None."""
    found = [record for record in log.rx
             if record.port == port and not record.abort and record.data == data]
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
