# Pause request per wire priority while two lossless classes of one port hand over XOFF

import pytest

import frames
import kf_regmap as rm
from conftest import Bench
from test_targets import CTRL, figure, pause_changes

SOURCE = 0
SV_EGRESS = 4
GOOSE_EGRESS = 5
SHARED_PRIO = 3
SV_CLASS = 5
GOOSE_CLASS = 6
SV_PRIO = 5
GOOSE_PRIO = 6

# Classes 5 and 6 both ride wire priority 3. With "own" each also rides its own priority,
# so bits 5 and 6 show the two pairs and bit 3 must be their OR in every cycle.
MAPS = {
    "own": 0x80 << 24 | (1 << SHARED_PRIO | 1 << GOOSE_PRIO) << 16
    | (1 << SHARED_PRIO | 1 << SV_PRIO) << 8 | 0x10,
    "shared": 0x80 << 24 | (1 << SHARED_PRIO) << 16 | (1 << SHARED_PRIO) << 8 | 0x10,
}

# Cycles from the release of the SV egress port to the start of the GOOSE frame that puts
# pair 6 into XOFF. A negative offset sends the GOOSE frame first. The span is wide enough
# that some rounds land pair 6's entry in the cycle before, the cycle of and the cycle after
# pair 5's exit, which the test checks.
OFFSETS = range(-16, 72)


def sv(size, number):
    return frames.plain(size, SOURCE, number, tag=0x900, da=frames.SV_DA,
                        ethertype=frames.ETYPE_SV)


def goose(size, number):
    return frames.plain(size, SOURCE, number, tag=0x901, da=frames.GOOSE_DA,
                        ethertype=frames.ETYPE_GOOSE)


def build(name, mode, mapping):
    """Each round puts pair 5 into XOFF and holds its frame on a paused egress port, then
    releases that port while a GOOSE frame puts pair 6 into XOFF, at a different offset in
    every round. In headroom mode the shared pool is empty, so a pair is in XOFF exactly
    while it holds a cell. In XOFF mode XOFF and XON are 1: pair 5 holds two cells and pair
    6 one before the round, and its second cell crosses XOFF."""
    bench = Bench(name)
    bench.stim.pace(SOURCE, "full")
    bench.port_cfg(SOURCE, rm.PORT_CTRL, CTRL | rm.PAUSE_EN)
    bench.port_cfg(SOURCE, rm.PFC_MAP_HI, MAPS[mapping])
    if mode == "headroom":
        bench.cfg(rm.SHARED_SIZE, 0)
    else:
        bench.cfg(rm.XON, 1)
        bench.cfg(rm.XOFF, 1)
    bench.pause(SV_EGRESS, 1 << SV_PRIO)
    bench.pause(GOOSE_EGRESS, 1 << GOOSE_PRIO)
    bench.wait(400)

    rounds = []
    number = 0
    for offset in OFFSETS:
        bench.tx(SOURCE, sv(200 if mode == "xoff" else 100, number), 1 << SV_EGRESS)
        if mode == "xoff":
            bench.tx(SOURCE, goose(100, number), 1 << GOOSE_EGRESS)
        bench.sync()
        bench.wait(150)
        start = bench.action(lambda model: None)
        entering = goose(100, number + 1000)
        if offset >= 0:
            bench.pause(SV_EGRESS, 0)
            bench.wait(offset)
            bench.tx(SOURCE, entering, 1 << GOOSE_EGRESS)
        else:
            bench.tx(SOURCE, entering, 1 << GOOSE_EGRESS)
            bench.wait(-offset)
            bench.pause(SV_EGRESS, 0)
        bench.sync()
        bench.wait(150)
        bench.pause(GOOSE_EGRESS, 0)
        bench.drain(200)
        bench.pause(SV_EGRESS, 1 << SV_PRIO)
        bench.pause(GOOSE_EGRESS, 1 << GOOSE_PRIO)
        end = bench.action(lambda model: None)
        rounds.append((offset, start, end))
        number += 1
    bench.rd(rm.port_reg(SOURCE, rm.PAUSE_REQ))
    bench.settle()
    bench.run()
    return bench, rounds


def bit_changes(changes, bit):
    """(cycle, value) of one bit wherever it changes, from the port's mask changes."""
    found = []
    level = 0
    for cycle, mask in changes:
        if mask >> bit & 1 != level:
            level = mask >> bit & 1
            found.append((cycle, level))
    return found


def level_at(changes, cycle):
    level = 0
    for when, value in changes:
        if when > cycle:
            break
        level = value
    return level


def union_changes(first, second):
    """Changes of the OR of two bits given by their change lists."""
    cycles = sorted({cycle for cycle, _ in first} | {cycle for cycle, _ in second})
    found = []
    level = 0
    for cycle in cycles:
        value = level_at(first, cycle) | level_at(second, cycle)
        if value != level:
            level = value
            found.append((cycle, value))
    return found


def short_gaps(changes, limit=8):
    """Falls followed by a rise within limit cycles."""
    return [(fall, rise) for (fall, low), (rise, high) in zip(changes, changes[1:])
            if low == 0 and high == 1 and rise - fall <= limit]


@pytest.mark.parametrize("mode", ["headroom", "xoff"])
def test_pause_handover_on_shared_priority(mode):
    own, own_rounds = build(f"pause_map_{mode}_own", mode, "own")
    shared, _ = build(f"pause_map_{mode}_shared", mode, "shared")
    problems = []

    # Formula in every cycle with each pair also on its own priority
    changes = pause_changes(own.log, SOURCE)
    allowed = 1 << SHARED_PRIO | 1 << SV_PRIO | 1 << GOOSE_PRIO
    for cycle, mask in changes:
        if mask & ~allowed:
            problems.append(f"own map: request {mask:02x} at {cycle} outside {allowed:02x}")
        pairs = (mask >> SV_PRIO | mask >> GOOSE_PRIO) & 1
        if mask >> SHARED_PRIO & 1 != pairs:
            problems.append(f"own map: request {mask:02x} at {cycle}, priority {SHARED_PRIO} "
                            f"is not the OR of the pairs")
    sv_bit = bit_changes(changes, SV_PRIO)
    goose_bit = bit_changes(changes, GOOSE_PRIO)
    either = union_changes(sv_bit, goose_bit)
    for fall, rise in short_gaps(bit_changes(changes, SHARED_PRIO)):
        if any(level_at(either, cycle) for cycle in range(fall, rise)):
            problems.append(f"own map: priority {SHARED_PRIO} low from {fall} to {rise} with a "
                            f"pair in XOFF")

    # Each round: pair 5 leaves, pair 6 enters, at this distance
    distances = {}
    for offset, start, end in own_rounds:
        low, high = own.cycle_of(start), own.cycle_of(end)
        leaves = [cycle for cycle, value in sv_bit if low < cycle < high and not value]
        enters = [cycle for cycle, value in goose_bit if low < cycle < high and value]
        if len(leaves) != 1 or len(enters) != 1:
            problems.append(f"offset {offset}: pair 5 left XOFF at {leaves}, pair 6 entered at "
                            f"{enters}, expected once each")
            continue
        distances[offset] = enters[0] - leaves[0]
    met = sorted(set(distances.values()) & {-1, 0, 1})
    if met != [-1, 0, 1]:
        problems.append(f"pair 6 entered XOFF at {sorted(set(distances.values()))} cycles from "
                        f"pair 5 leaving, so the handover missed some of -1, 0 and 1")

    # The shared priority alone: the same stimulus gives the same pair timing, so the bit
    # follows the OR of the pairs seen above, with no gap at a handover
    shared_changes = pause_changes(shared.log, SOURCE)
    stray = [(cycle, mask) for cycle, mask in shared_changes if mask & ~(1 << SHARED_PRIO)]
    if stray:
        problems.append(f"shared map: requests outside priority {SHARED_PRIO}: {stray[:4]}")
    shared_bit = bit_changes(shared_changes, SHARED_PRIO)
    if shared_bit != either:
        wrong = [item for item in shared_bit if item not in either][:6]
        problems.append(f"shared map: priority {SHARED_PRIO} changes differ from the OR of the "
                        f"pairs, first differences {wrong}")
    for fall, rise in short_gaps(shared_bit):
        if any(level_at(either, cycle) for cycle in range(fall, rise)):
            problems.append(f"shared map: priority {SHARED_PRIO} low from {fall} to {rise} "
                            f"while a pair was in XOFF")

    # PAUSE_EVENTS against the model, one entry per pair and round
    for bench in (own, shared):
        if bench.model.counters[SOURCE]["PAUSE_EVENTS"] != 2 * len(OFFSETS):
            problems.append(f"{bench.name}: model counts "
                            f"{bench.model.counters[SOURCE]['PAUSE_EVENTS']} pause events")
    figure(f"pause_map_{mode}_handover_distances", sorted(set(distances.values())), "cycles")
    for bench in (own, shared):
        bench.problems.extend(problems)
        problems = []
        bench.finish()
