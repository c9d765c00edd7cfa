# Configuration writes while frames flow: pause enable, XOFF and XON, scheduling

import bisect
import random
from collections import Counter

import frames
import kf_regmap as rm
from conftest import Bench
from test_pfc import EGRESS_FIFO_BYTES, picked_before_rise
from test_review import check_pause_history, pause_req, read_value
from test_targets import CTRL, check_subsequence, figure, pause_changes, sent_frames

GOOSE_PRIO = 6
SV_PRIO = 5
RISE_LIMIT = 40
# A write whose pready is high at edge W reaches o_pause_req at edge W + 3, because
# admission registers its settings before it uses them.
CLEAR_LIMIT = 3


def request_at(log, port, cycle):
    """o_pause_req of a port as sampled at the edge of the given cycle."""
    changes = pause_changes(log, port)
    position = bisect.bisect_right([when for when, _ in changes], cycle)
    return changes[position - 1][1] if position else 0


def request_problems(log, port, low, high, want, label):
    """The request of a port over the edges low to high, inclusive."""
    problems = []
    if request_at(log, port, low) != want:
        problems.append(f"{label}: port {port} request {request_at(log, port, low):02x} at "
                        f"{low}, expected {want:02x}")
    for cycle, mask in pause_changes(log, port):
        if low < cycle <= high and mask != want:
            problems.append(f"{label}: port {port} request {mask:02x} at {cycle}, expected "
                            f"{want:02x} from {low} to {high}")
    return problems


def first_rise(log, port, bit, after):
    for cycle, mask in pause_changes(log, port):
        if cycle > after and mask >> bit & 1:
            return cycle
    return None


def test_pause_en_toggled_in_xoff(bench):
    """PAUSE_EN is cleared while two pairs of a port are in XOFF and set again while they
    still are. The request is zero from the cycle after the clear, comes back after the set
    because the pairs kept counting, and every frame is delivered."""
    source, egress = 1, 4
    bench.port_cfg(source, rm.PORT_CTRL, CTRL | rm.PAUSE_EN)
    bench.wait(400)
    bench.pause(egress, 1 << GOOSE_PRIO | 1 << SV_PRIO)
    for number in range(10):
        bench.tx(source, frames.goose(300, source, number), 1 << egress)
        bench.tx(source, frames.sampled_values(source, number, samples=40), 1 << egress)
    bench.sync()
    bench.wait(200)
    held = pause_req(bench, source)

    # Cleared while in XOFF, frames of the port now take the guaranteed pool
    bench.port_cfg(source, rm.PORT_CTRL, CTRL)
    cleared = len(bench.apb) - 1
    bench.wait(CLEAR_LIMIT)
    off = pause_req(bench, source)
    for number in range(10, 16):
        bench.tx(source, frames.goose(300, source, number), 1 << egress)
    bench.sync()
    bench.wait(200)
    still_off = pause_req(bench, source)
    bench.rd(rm.STATUS)

    # Set again with the pairs still over XOFF
    bench.port_cfg(source, rm.PORT_CTRL, CTRL | rm.PAUSE_EN)
    setting = len(bench.apb) - 1
    bench.wait(100)
    back = pause_req(bench, source)
    bench.rd(rm.stat_reg(source, "PAUSE_EVENTS"))
    go = bench.pause(egress, 0)
    bench.sync()
    bench.drain(500)
    after = pause_req(bench, source)
    bench.settle()
    bench.run()

    log = bench.log
    both = 1 << GOOSE_PRIO | 1 << SV_PRIO
    for mark, want in ((held, both), (off, 0), (still_off, 0), (back, both), (after, 0)):
        if read_value(bench, mark) != want:
            bench.problems.append(f"PAUSE_REQ {read_value(bench, mark):02x} at "
                                  f"{log.apb[mark].cycle}, expected {want:02x}")
    clear_cycle = log.apb[cleared].cycle
    set_cycle = log.apb[setting].cycle
    bench.problems += request_problems(log, source, clear_cycle + CLEAR_LIMIT, set_cycle, 0,
                                       "PAUSE_EN clear")
    returned = first_rise(log, source, GOOSE_PRIO, set_cycle)
    release = bench.cycle_of(go)
    if returned is None or returned > release:
        bench.problems.append(f"request not back between the PAUSE_EN write at {set_cycle} and "
                              f"the release at {release}")
    else:
        bench.problems += request_problems(log, source, returned, release, both, "PAUSE_EN set")
    check_pause_history(bench, source)
    falls = [cycle for cycle, mask in pause_changes(log, source)
             if cycle > clear_cycle and not mask]
    if falls:
        figure("pause_en_clear_to_request_low", falls[0] - clear_cycle, "cycles")
    if returned:
        figure("pause_en_set_to_request_high", returned - set_cycle, "cycles")
    bench.finish()


def goose_cells(bench, source, egress, first, count):
    for number in range(first, first + count):
        bench.tx(source, frames.goose(rm.CELL_BYTES, source, number), 1 << egress)


def test_xoff_changed_mid_traffic(bench):
    """XOFF lowered under a pair's count puts it into XOFF by the next cell at the latest,
    and XOFF raised above the count does not take it out again."""
    source, egress = 2, 5
    bench.port_cfg(source, rm.PORT_CTRL, CTRL | rm.PAUSE_EN)
    bench.wait(400)
    bench.pause(egress, 1 << GOOSE_PRIO)
    goose_cells(bench, source, egress, 0, 20)
    bench.sync()
    bench.wait(200)
    below = pause_req(bench, source)
    bench.cfg(rm.XOFF, 18)
    lowered = len(bench.apb) - 1
    bench.wait(200)
    goose_cells(bench, source, egress, 20, 1)
    bench.sync()
    bench.wait(200)
    above = pause_req(bench, source)

    # Raising XOFF again leaves the pair in XOFF until its count falls below XON
    bench.cfg(rm.XOFF, 60)
    raised = len(bench.apb) - 1
    goose_cells(bench, source, egress, 21, 4)
    bench.sync()
    bench.wait(300)
    held = pause_req(bench, source)
    go = bench.pause(egress, 0)
    bench.sync()
    bench.drain(500)
    after = pause_req(bench, source)
    bench.settle()
    bench.run()

    log = bench.log
    for mark, want in ((below, 0), (above, 1 << GOOSE_PRIO), (held, 1 << GOOSE_PRIO),
                       (after, 0)):
        if read_value(bench, mark) != want:
            bench.problems.append(f"PAUSE_REQ {read_value(bench, mark):02x} at "
                                  f"{log.apb[mark].cycle}, expected {want:02x}")
    write_cycle = log.apb[lowered].cycle
    bench.problems += request_problems(log, source, 0, write_cycle, 0, "count 20, XOFF 24")
    cell = log.completed(source, 20)
    rise = first_rise(log, source, GOOSE_PRIO, write_cycle)
    if rise is None or rise > cell.first + RISE_LIMIT:
        bench.problems.append(f"request rose at {rise}, the 21st cell began at {cell.first}")
    else:
        bench.problems += request_problems(log, source, rise, bench.cycle_of(go),
                                           1 << GOOSE_PRIO, "XOFF raised while in XOFF")
        figure("xoff_write_to_request_high", rise - write_cycle, "cycles")
    if log.apb[raised].slverr:
        bench.problems.append("XOFF 60 refused")
    check_pause_history(bench, source)
    bench.finish()


def test_xon_changed_mid_traffic(bench):
    """XON lowered below a pair's count keeps it in XOFF while credits take the count under
    the old XON. XON raised above the count lets it leave, at the latest once empty."""
    source, first_egress, second_egress = 3, 6, 7
    bench.port_cfg(source, rm.PORT_CTRL, CTRL | rm.PAUSE_EN)
    bench.wait(400)
    bench.pause(first_egress, 1 << GOOSE_PRIO)
    bench.pause(second_egress, 1 << GOOSE_PRIO)
    rng = random.Random(1470)
    targets = [first_egress] * 12 + [second_egress] * 20
    rng.shuffle(targets)
    for number, egress in enumerate(targets):
        bench.tx(source, frames.goose(rm.CELL_BYTES, source, number), 1 << egress)
    bench.sync()
    bench.wait(200)
    bench.cfg(rm.XON, 8)
    lowered = len(bench.apb) - 1
    partial = bench.pause(second_egress, 0)
    bench.sync()
    bench.drain(400)
    held = pause_req(bench, source)
    bench.cfg(rm.XON, 20)
    raised = len(bench.apb) - 1
    bench.wait(200)
    go = bench.pause(first_egress, 0)
    bench.sync()
    bench.drain(500)
    after = pause_req(bench, source)
    bench.rd(rm.XON)
    bench.settle()
    bench.run()

    log = bench.log
    for mark, want in ((held, 1 << GOOSE_PRIO), (after, 0)):
        if read_value(bench, mark) != want:
            bench.problems.append(f"PAUSE_REQ {read_value(bench, mark):02x} at "
                                  f"{log.apb[mark].cycle}, expected {want:02x}")
    if log.apb[lowered].slverr or log.apb[raised].slverr:
        bench.problems.append("an XON write was refused")
    rise = first_rise(log, source, GOOSE_PRIO, 0)
    if rise is None or rise > log.apb[lowered].cycle:
        bench.problems.append(f"request rose at {rise}, after the XON write")
    else:
        bench.problems += request_problems(log, source, rise, log.apb[raised].cycle,
                                           1 << GOOSE_PRIO, "count 12, XON 8")
    out = sent_frames(log, second_egress, after=bench.cycle_of(partial))
    if len(out) != 20:
        bench.problems.append(f"{len(out)} of 20 frames left port {second_egress}")
    check_pause_history(bench, source)
    bench.finish()


# Scheduling

def dwrr_order(queues, quanta_at, lossless=()):
    """Classes in the order the round robin serves them, from queues of stored lengths per
    class, with the quanta used by the n-th pick given by quanta_at(n)."""
    queues = {cls: list(lengths) for cls, lengths in queues.items()}
    deficit = [0] * rm.NUM_CLASSES
    pointer = rm.NUM_CLASSES - 1
    order = []
    while any(queues.values()):
        quanta = quanta_at(len(order))
        while True:
            cls = pointer
            queue = queues.get(cls, [])
            if cls in lossless:
                pointer = (cls - 1) % rm.NUM_CLASSES
            elif queue and deficit[cls] > 0:
                deficit[cls] -= queue.pop(0)
                order.append(cls)
                break
            elif queue:
                deficit[cls] += quanta[cls]
                pointer = (cls - 1) % rm.NUM_CLASSES
            else:
                deficit[cls] = 0
                pointer = (cls - 1) % rm.NUM_CLASSES
    return order


def quantum_registers(values):
    return [values[2 * pair] | values[2 * pair + 1] << 16 for pair in range(4)]


def test_quantum_changed_while_backlogged(bench):
    """Quanta of classes 0 to 3 rewritten while their queues are backlogged. The frames
    taken after each write follow its new quanta, those before it the old ones."""
    port, source = 6, 0
    # Weights scaled by four to the legal range. The frames are long, so that the deficits
    # still run out every turn or two and the order tells the old quanta from the new.
    before = [1024, 1200, 1200, 2000, 6144, 6144, 6144, 6144]
    after = [6000, 3200, 3200, 10000, 6144, 6144, 6144, 6144]
    bench.cfg(rm.LOSSLESS, 0)
    for pair, value in enumerate(quantum_registers(before)):
        bench.port_cfg(port, rm.QUANTUM01 + 4 * pair, value)
    bench.pause(port, 0xFF)
    rng = random.Random(1480)
    order = [cls for cls in range(4) for _ in range(12)]
    rng.shuffle(order)
    queues = {cls: [] for cls in range(4)}
    for number, cls in enumerate(order):
        size = rng.choice((1000, 1200, 1400, 1524))
        queues[cls].append(size)
        bench.tx(source, frames.plain(size, source, number, tag=0x1480, vlan=(cls, 10)), 1 << port)
    bench.sync()
    bench.wait(200)
    bench.pause(port, 0)
    bench.wait(2100)
    written = []
    for pair in range(2):
        bench.port_cfg(port, rm.QUANTUM01 + 4 * pair, quantum_registers(after)[pair])
        written.append(len(bench.apb) - 1)
    bench.settle()
    bench.run()

    log = bench.log
    classes = {record.data: record.cls for record in bench.model.expected_records()[port]}
    out = sent_frames(log, port)
    seen = [classes.get(rx.data) for rx in out]

    # A write applies from the first pick after it. The frames picked before it are those
    # started by then and at most one more, read into the egress FIFO ahead of its turn.
    started = [sum(1 for rx in out if rx.first <= log.apb[mark].cycle) for mark in written]

    def quanta(low_switch, high_switch):
        def at(pick):
            low = after[:2] if pick >= low_switch else before[:2]
            high = after[2:4] if pick >= high_switch else before[2:4]
            return low + high + before[4:]
        return at

    matches = [(low, high) for low in range(len(seen) + 1) for high in range(low, len(seen) + 1)
               if dwrr_order(queues, quanta(low, high)) == seen]
    allowed = [(low, high) for low, high in matches
               if started[0] <= low <= started[0] + 1 and started[1] <= high <= started[1] + 1]
    if not allowed:
        bench.problems.append(f"order {seen} fits new quanta from picks {matches[:10]}, "
                              f"{started} frames had started at the writes")
    if dwrr_order(queues, quanta(len(seen), len(seen))) == seen:
        bench.problems.append("order fits the old quanta throughout, the writes changed nothing")
    figure("quantum_switch_picks", matches[:10], "picks")
    figure("quantum_frames_started_at_writes", started, "frames")
    bench.finish()


def test_pfc_map_changed_while_backlogged(bench):
    """PFC_MAP_LO rewritten while the partner pauses priority 3: class 1 moves onto the
    paused priority and class 3 off it, with classes 0 to 3 backlogged."""
    port, source = 2, 0
    bench.cfg(rm.LOSSLESS, 0)
    bench.pace(source, "full")
    bench.stim.ready(port, "rand", 30)
    bench.pause(port, 1 << 3)
    rng = random.Random(1490)
    order = [cls for cls in range(4) for _ in range(10)]
    rng.shuffle(order)
    for number, cls in enumerate(order):
        size = rng.choice((200, 400, 700))
        bench.tx(source, frames.plain(size, source, number, tag=0x1490, vlan=(cls, 10)), 1 << port)
    bench.sync()
    bench.port_cfg(port, rm.PFC_MAP_LO, 0x10040801)
    written = len(bench.apb) - 1
    bench.wait(9000)
    go = bench.pause(port, 0)
    bench.settle()
    bench.run()

    log = bench.log
    classes = {record.data: record.cls for record in bench.model.expected_records()[port]}
    out = sent_frames(log, port)
    write_cycle = log.apb[written].cycle
    release = bench.cycle_of(go)
    early = [rx for rx in out if classes[rx.data] == 3 and rx.first <= write_cycle]
    if early:
        bench.problems.append(f"{len(early)} class 3 frames started while priority 3 carried it")
    wrong, picked, most, _ = picked_before_rise(out, write_cycle, release,
                                                lambda rx: classes[rx.data] == 1)
    for rx in wrong[:3]:
        bench.problems.append(f"class 1 frame started at {rx.first}, after the map put it on the "
                              f"paused priority at {write_cycle}, with more than "
                              f"{EGRESS_FIFO_BYTES} bytes ahead")
    moved = [rx for rx in out if classes[rx.data] == 3 and write_cycle < rx.first < release]
    if not moved:
        bench.problems.append("no class 3 frame left between the map write and the release")
    backlog = [rx for rx in out if classes[rx.data] == 1 and rx.first > release]
    if not backlog:
        bench.problems.append("class 1 was not backlogged at the write, nothing was tested")
    figure("pfc_map_class1_picked_before_write", len(picked), "frames")
    figure("pfc_map_class3_after_write", len(moved), "frames")
    bench.finish()


# Pool, threshold, pause and scheduling writes under congestion

CHURN_CYCLES = 20_000
PAUSING = (0, 1, 2, 3)


def churn_write(bench, rng):
    choice = rng.randrange(7)
    if choice == 0:
        bench.cfg(rm.ALPHA, rng.randint(0, 6))
    elif choice == 1:
        bench.cfg(rm.SHARED_SIZE, rng.choice((80, 200, 400, 704)))
    elif choice == 2:
        bench.cfg(rm.GUAR_SIZE + 4 * rng.choice((0, 1, 2, 3, 4, 7)), rng.choice((4, 16, 32)))
    elif choice == 3:
        xon = rng.randint(4, 30)
        bench.cfg(rm.XOFF, xon + rng.randint(0, 20))
        bench.cfg(rm.XON, xon)
    elif choice == 4:
        port = rng.choice(PAUSING)
        bench.port_cfg(port, rm.PORT_CTRL, CTRL | (rm.PAUSE_EN if rng.random() < 0.6 else 0))
    elif choice == 5:
        bench.port_cfg(rng.randrange(rm.NUM_PORTS), rm.QUANTUM01 + 4 * rng.randrange(4),
                       rng.randint(64, 3000) | rng.randint(64, 3000) << 16)
    else:
        bench.port_cfg(rng.randrange(rm.NUM_PORTS), rm.PFC_MAP_LO, rng.getrandbits(32))


def test_config_churn():
    """Random writes of pool sizes, alpha, XOFF and XON, PAUSE_EN, quanta and the class map
    while nine ports overload random egress ports. Best effort may be dropped wherever the
    specification lets admission choose, but nothing is corrupted, duplicated or reordered
    within its source and class, no lossless frame is lost, and the counters agree with
    what left."""
    rng = random.Random(1495)
    bench = Bench("config_churn")
    for port in PAUSING:
        bench.port_cfg(port, rm.PORT_CTRL, CTRL | rm.PAUSE_EN)
    for port in range(rm.NUM_PORTS):
        bench.pace(port, "line")
        bench.stim.ready(port, "rand", rng.randint(25, 70))
    bench.wait(400)
    lossless = set()
    for port in range(rm.NUM_PORTS):
        elapsed = 0.0
        number = 0
        while elapsed < CHURN_CYCLES:
            dest = 1 << rng.choice([other for other in range(rm.NUM_PORTS) if other != port])
            if rng.random() < 0.1:
                data = frames.goose(rng.choice((100, 200, 250)), port, number)
                lossless.add(data)
            else:
                cls = rng.randrange(8)
                data = frames.plain(rng.choice((64, 200, 600, 1000, 1500)), port, number,
                                    tag=0x1495, vlan=(cls, 10) if cls not in (5, 6) else None)
            if rng.random() < 0.1:
                dest |= 1 << rng.choice([other for other in range(rm.NUM_PORTS) if other != port])
            bench.tx(port, data, dest)
            elapsed += (len(data) + 24) * 16 / 25
            number += 1
    for _ in range(120):
        bench.wait(rng.randint(50, 250))
        churn_write(bench, rng)
    bench.sync()
    bench.drain(3000)
    marks = {}
    for port in range(rm.NUM_PORTS):
        for name in ("RX_FRAMES", "TX_FRAMES", "TX_DROP", "DROP_ADMIT"):
            bench.rd(rm.stat_reg(port, name), check=name == "RX_FRAMES")
            marks[(port, name)] = len(bench.apb) - 1
    for cls in range(rm.NUM_CLASSES):
        bench.rd(rm.DROP_CLASS + 4 * cls, check=False)
        marks[cls] = len(bench.apb) - 1
    bench.rd(rm.STATUS, check=False)
    marks["STATUS"] = len(bench.apb) - 1
    bench.run()

    log = bench.log
    problems = list(bench.problems)
    expected = bench.model.expected_records()
    copies = Counter()
    for port in range(rm.NUM_PORTS):
        want = expected[port]
        allowed = {sent.data for sent in want}
        seen = [rx.data for rx in sent_frames(log, port)]
        strangers = [data for data in seen if data not in allowed]
        if strangers:
            problems.append(f"port {port}: {len(strangers)} frames the model never sends there")
        repeated = [data for data, count in Counter(seen).items() if count > 1]
        if repeated:
            problems.append(f"port {port}: {len(repeated)} frames sent twice")
        copies.update(seen)
        for source in range(rm.NUM_PORTS):
            for cls in range(rm.NUM_CLASSES):
                stream = [sent.data for sent in want if (sent.src, sent.cls) == (source, cls)]
                kept = set(stream)
                got = [data for data in seen if data in kept]
                if not check_subsequence(stream, got):
                    problems.append(f"port {port}: source {source} class {cls} out of order")
                if cls in (5, 6) and len(got) != len(stream):
                    problems.append(f"port {port}: {len(stream) - len(got)} lossless frames of "
                                    f"source {source} lost")
        sent_count = log.apb[marks[(port, "TX_FRAMES")]].data
        if sent_count != len(seen):
            problems.append(f"TX_FRAMES[{port}] {sent_count}, {len(seen)} frames left")
        missing = len(want) - len(seen)
        if log.apb[marks[(port, "TX_DROP")]].data > missing:
            problems.append(f"TX_DROP[{port}] {log.apb[marks[(port, 'TX_DROP')]].data}, only "
                            f"{missing} copies missing")
    whole = sum(1 for port in range(rm.NUM_PORTS) for frame in bench.stim.frames[port]
                if copies[frame.data] == 0)
    admit = sum(log.apb[marks[(port, "DROP_ADMIT")]].data for port in range(rm.NUM_PORTS))
    by_class = sum(log.apb[marks[cls]].data for cls in range(rm.NUM_CLASSES))
    if admit != whole or by_class != whole:
        problems.append(f"{whole} frames left nowhere, DROP_ADMIT sums to {admit}, DROP_CLASS "
                        f"to {by_class}")
    if log.apb[marks["STATUS"]].data >> 16 != rm.NUM_CELLS:
        problems.append(f"FREE_CELLS {log.apb[marks['STATUS']].data >> 16} after the drain")
    figure("churn_copies_out", sum(copies.values()), "frames")
    figure("churn_dropped_whole", whole, "frames")
    figure("churn_lossless_in", len(lossless), "frames")
    assert whole > 0, "nothing was dropped, so admission was never under pressure"
    assert not problems, "\n".join(problems[:40])
