# Target 4 with every port idle: ten GOOSE frames ending together, one to each egress port

import random
from collections import Counter, defaultdict

import pytest

import kf_regmap as rm
from conftest import PACINGS, Miss, mac_span
from test_continuity import offered_load
from test_targets import (COLLISION_SIZE, LATENCY_LIMIT, cells, figure, first_cell_banks,
                          goose_like, steer_banks)

SEEDS = {"line": 0xB10, "full": 0xB20, "mac": 0xB30}
ROUNDS = 200
TAG = 0xB00
STEER_TAG = 0xB40
# Cycles without an egress beat after a round, then a random gap ahead of the next one.
# Every egress line is free again by then, so a MAC takes a first beat in the cycle it is
# valid, and the logged first beat gives the latency.
QUIET = 60
GAP = range(0, 100)
# The free engine returns a chain one cell every three cycles after the first, so the
# cells of a round of longer frames come back that much later
FREE_CYCLES = 3


def derangement(rng):
    """Egress port of each ingress port: every port gets one frame, none its own."""
    while True:
        dests = list(range(rm.NUM_PORTS))
        rng.shuffle(dests)
        if all(port != dest for port, dest in enumerate(dests)):
            return dests


def ten_idle_ports(bench, pacing, bank=None, size=COLLISION_SIZE, egress=None):
    # With bank set, frames sent ahead of every round put the first cells of all ten GOOSE
    # frames in that bank. Otherwise port p starts round r in bank (p + r c) mod 2 for
    # frames of c cells, five frames in each bank. egress overrides the pacing's egress MACs.
    rng = random.Random(SEEDS[pacing])
    ingress, paced_egress = PACINGS[pacing]
    egress = egress or paced_egress
    beats = -(-size // 4)
    bench.pace_all(ingress)
    for port in range(rm.NUM_PORTS):
        bench.stim.ready(port, egress)
    bench.wait(400)

    # The STATUS read ahead of each round shows the buffer empty (checked by the model)
    rounds = []
    for number in range(ROUNDS):
        if bank is not None:
            steer_banks(bench, {}, bank, STEER_TAG)
            bench.sync()
            bench.drain(QUIET)
        bench.wait(FREE_CYCLES * rm.NUM_PORTS * (cells(size) - 1))
        bench.rd(rm.STATUS)
        bench.wait(rng.choice(GAP))
        dests = derangement(rng)
        sent = {}
        for port, dest in enumerate(dests):
            index = len(bench.stim.frames[port])
            data = goose_like(size, port, number, TAG)
            bench.tx(port, data, 1 << dest)
            sent[port] = (index, dest, data)
        rounds.append(sent)
        bench.sync()
        bench.drain(QUIET)
    bench.settle()
    bench.run(keep_errors=True)
    if pacing != "full":
        bench.check_no_stall()

    log = bench.log
    out = defaultdict(list)
    for rx in log.rx:
        if not rx.abort:
            out[rx.port].append(rx)

    # Cell banks follow from the allocation rule only if every frame took all its cells
    dropped = {(port, name): count for port in range(rm.NUM_PORTS)
               for name, count in bench.model.counters[port].items()
               if name.startswith("DROP_") and count}
    if dropped:
        bench.problems.append(f"frames dropped, so the first-cell banks are unknown: {dropped}")
    banks = first_cell_banks(bench)
    wanted = Counter({bank: rm.NUM_PORTS} if bank is not None else
                     {0: rm.NUM_PORTS // 2, 1: rm.NUM_PORTS // 2})
    worst = (-1, None)
    least = None
    late = []
    for number, sent in enumerate(rounds):
        arrivals = {port: log.completed(port, index) for port, (index, _, _) in sent.items()}
        if None in arrivals.values():
            bench.problems.append(f"round {number}: a frame was not taken")
            continue
        firsts = {record.first for record in arrivals.values()}
        ends = {record.last for record in arrivals.values()}
        if len(firsts) != 1 or len(ends) != 1:
            bench.problems.append(f"round {number}: first beats in {sorted(firsts)}, "
                                  f"last beats in {sorted(ends)}")
            continue
        first, end = firsts.pop(), ends.pop()
        round_banks = Counter(banks[(port, index)] for port, (index, _, _) in sent.items())
        if round_banks != wanted:
            bench.problems.append(f"round {number}: first cells per bank {dict(round_banks)}, "
                                  f"wanted {dict(wanted)}")
        if pacing == "full" and end != first + beats - 1:
            bench.problems.append(f"round {number}: {beats} beats took {end - first + 1} cycles")
        if pacing == "mac" and end - first not in mac_span(size):
            bench.problems.append(f"round {number}: last beat {end - first} cycles after the "
                                  f"first at byte pacing")

        for port, (_, dest, data) in sent.items():
            found = [rx for rx in out[dest] if rx.data == data]
            if len(found) != 1:
                bench.problems.append(f"round {number}: GOOSE {port}->{dest} sent "
                                      f"{len(found)} times")
                continue
            departure = found[0]
            ahead = [rx for rx in out[dest] if rx is not departure
                     and rx.first < departure.first and rx.last >= first]
            if ahead:
                bench.problems.append(f"round {number}: port {dest} was not idle")
            latency = departure.first - end
            least = latency if least is None else min(least, latency)
            if latency > worst[0]:
                worst = (latency, (number, port, dest))
            if latency > LATENCY_LIMIT:
                late.append(number)
                bench.problems.append(Miss("latency", f"round {number}: GOOSE {port}->{dest} in at {end}, "
                                           f"out at {departure.first}: {latency} cycles, "
                                           f"limit {LATENCY_LIMIT}"))
    name = pacing if bank is None else f"bank{bank}_{pacing}"
    if size != COLLISION_SIZE:
        name = f"{size}_{name}"
    figure(f"target4_ten_idle_{name}_max", worst[0], "cycles")
    figure(f"target4_ten_idle_{name}_min", least, "cycles")
    figure(f"target4_ten_idle_{name}_max_at", worst[1], "(round, source, port)")
    figure(f"target4_ten_idle_{name}_late_rounds", len(set(late)), f"of {ROUNDS}")
    bench.finish()


@pytest.mark.parametrize("pacing", PACINGS)
def test_ten_idle_ports(bench, pacing):
    ten_idle_ports(bench, pacing)


@pytest.mark.parametrize("bank", [0, 1], ids=["bank0", "bank1"])
@pytest.mark.parametrize("pacing", PACINGS)
def test_ten_idle_ports_one_bank(bench, pacing, bank):
    ten_idle_ports(bench, pacing, bank)


# The last beat of a 129- or 257-byte frame holds one byte, the first of a new cell. Every
# egress MAC takes a beat every cycle.
OPEN_CELL_SIZES = (129, 257)
OPEN_CELL_PACINGS = ("mac", "full")


def within_load(bench, name, pacing):
    """Count the words the ports ask for in every 64-cycle window before the checks, which
    fail a run outside the load of the latency bounds."""
    finish = bench.finish

    def counted(*args, **kwargs):
        offered_load(bench, name, {port: PACINGS[pacing][0] for port in range(rm.NUM_PORTS)})
        finish(*args, **kwargs)

    bench.finish = counted


@pytest.mark.parametrize("size", OPEN_CELL_SIZES)
@pytest.mark.parametrize("pacing", OPEN_CELL_PACINGS)
def test_ten_idle_ports_open_cell(bench, pacing, size):
    within_load(bench, f"target4_ten_idle_{size}_{pacing}", pacing)
    ten_idle_ports(bench, pacing, size=size, egress="on")


@pytest.mark.parametrize("bank", [0, 1], ids=["bank0", "bank1"])
@pytest.mark.parametrize("size", OPEN_CELL_SIZES)
@pytest.mark.parametrize("pacing", OPEN_CELL_PACINGS)
def test_ten_idle_ports_open_cell_one_bank(bench, pacing, size, bank):
    within_load(bench, f"target4_ten_idle_{size}_bank{bank}_{pacing}", pacing)
    ten_idle_ports(bench, pacing, bank, size, "on")
