# Lossless sources that keep sending after their pause request rose

import random
from collections import Counter

import frames
import kf_regmap as rm
import kftm_sim as sim
from conftest import Bench
from test_pfc import (WINDOW_BYTE_TIMES, Load, arrival_after_xoff, densest_pattern, final_reads,
                      partner_problems, pause_intervals)
from test_targets import (CTRL, PAUSE_REQ, cells, check_subsequence, figure, pause_changes,
                          sent_frames)

RESETS = {addr: reg.reset for addr, reg in rm.global_registers().items()}
HEAD_PAIR = RESETS[rm.HEAD_PAIR]
SHARED_SIZE = RESETS[rm.SHARED_SIZE]
GUARANTEED = RESETS[rm.GUAR_SIZE + 4 * 5]
RISE_LIMIT = 40

# Edge ports 0 to 2 ignore pause and run past their headroom. Interlink 8, which never
# pauses, runs past the guaranteed pool of its class. Port 3 is a partner that honours
# pause. Port 4 is held by its MAC and port 5 is paused on the lossless priorities, so
# nothing they hold leaves until the release. Ports 6, 7 and 9 send lossless and best-effort
# background traffic to readers that run throughout.
IGNORING = (0, 1, 2)
RING = 8
OVERRUN = (*IGNORING, RING)
HONOURING = 3
HELD = 4
PAUSED = 5
CLASS_OF = {0: 6, 1: 5, 2: 6, RING: 5, HONOURING: 6}
DEST_OF = {0: 1 << HELD, 1: 1 << PAUSED, 2: 1 << HELD | 1 << PAUSED, RING: 1 << HELD,
           HONOURING: 1 << PAUSED}
CAP_OF = {0: HEAD_PAIR, 1: HEAD_PAIR, 2: HEAD_PAIR, RING: GUARANTEED}
# Source: (egress port, class), the lossless one from an edge port without pause
BACKGROUND = {6: (7, 6), 7: (6, 0), 9: (PAUSED, 2)}

# Phase 1 fills the shared pool exactly with 11-cell frames from the three ignoring ports.
# Every cell finds room whatever the interleaving, so each pair starts phase 2 with no
# headroom cell and the shared pool full.
FILL_SIZE = 1400
FILL_FRAMES = {0: 22, 1: 21, 2: 21}
assert sum(FILL_FRAMES.values()) * cells(FILL_SIZE) == SHARED_SIZE

# Idle cycles of an ignoring source after a burst, far past the few cycles in which the
# cells of a dropped frame are credited, so the next frame sees them
GAP = 1000


def lossless(cls, size, port, index, tag):
    da, ethertype = ((frames.GOOSE_DA, frames.ETYPE_GOOSE) if cls == 6
                     else (frames.SV_DA, frames.ETYPE_SV))
    return frames.plain(size, port, index, tag=tag, da=da, ethertype=ethertype)


def pool_fill(sizes, cap):
    """Cells a source holds in its last pool after sizes arrive with the shared pool full,
    and how many frames fit. Used to shape the stimulus only."""
    held = 0
    kept = 0
    for size in sizes:
        if held + cells(size) <= cap:
            held += cells(size)
            kept += 1
    return held, kept


def overrun_burst(rng, count):
    """Sizes in rising cell counts, so once a frame finds the cap every later one does too,
    whether or not the cells of the dropped one were credited by then."""
    return sorted((rng.randint(rm.MIN_LEN, 1524) for _ in range(count)), key=cells)


def test_sources_ignore_pause():
    """Three pausing edge ports go on at the full stream rate past their headroom into held
    and paused egress ports, and an interlink past the guaranteed pool of its class, while a
    fourth edge port honours pause and sends the densest pattern of its window. The model
    decides which frames are kept, and every drop must be counted in DROP_ADMIT and
    DROP_CLASS. Then the held ports read at the full rate, every kept frame leaves and the
    buffer empties."""
    rng = random.Random(47)
    bench = Bench("pause_overrun", seed=47)
    for port in (*IGNORING, HONOURING):
        bench.port_cfg(port, rm.PORT_CTRL, CTRL | rm.PAUSE_EN)
    bench.port_cfg(9, rm.DEFAULT, 1 | BACKGROUND[9][1] << 12)
    for port in OVERRUN:
        bench.pace(port, "full")
    bench.stim.partner(HONOURING, rm.PARTNER_DELAY)
    for port in range(rm.NUM_PORTS):
        bench.stim.ready(port, "line")
    bench.hold(HELD)
    bench.pause(PAUSED, 0x60)
    bench.wait(400)

    # Shared pool filled
    number = {port: 0 for port in range(rm.NUM_PORTS)}

    def send(port, size, tag, cls=None, dest=None):
        cls = CLASS_OF[port] if cls is None else cls
        data = lossless(cls, size, port, number[port], tag)
        # The partner's queue is the wire priority, which the reset map makes the class
        bench.tx(port, data, DEST_OF[port] if dest is None else dest, prio=cls)
        number[port] += 1
        return data

    for index in range(max(FILL_FRAMES.values())):
        for port in IGNORING:
            if index < FILL_FRAMES[port]:
                send(port, FILL_SIZE, 0xA10)
    bench.sync()
    bench.wait(200)

    # Overrun, the honouring partner and the background load in one span
    bursts = {0: overrun_burst(rng, 24), 1: overrun_burst(rng, 40), 2: overrun_burst(rng, 24),
              RING: overrun_burst(rng, 16)}
    held_after = {}
    for port, sizes in bursts.items():
        held_after[port], kept = pool_fill(sizes, CAP_OF[port])
        assert kept < len(sizes)
        for size in sizes:
            send(port, size, 0xA20)
    pattern = densest_pattern(WINDOW_BYTE_TIMES)
    assert sum(cells(size) for size in pattern) == HEAD_PAIR
    honoured = [send(HONOURING, size, 0xA30) for size in pattern]
    for port, (egress, cls) in BACKGROUND.items():
        for index in range(30):
            size = rng.randint(rm.MIN_LEN, 7 * rm.CELL_BYTES)
            if cls == 6:
                data = lossless(6, size, port, index, 0xA40)
            else:
                data = frames.plain(size, port, index, tag=0xA40)
            bench.tx(port, data, 1 << egress)
    bench.sync()

    # After a gap each source that overran gets a frame that fills its pool to the cap
    # exactly, then after another gap a one-cell frame that finds the cap
    bench.wait(GAP)
    exact = {}
    for port in OVERRUN:
        room = CAP_OF[port] - held_after[port]
        if room:
            exact[port] = send(port, room * rm.CELL_BYTES, 0xA50)
    bench.sync()
    bench.wait(GAP)
    over = {port: send(port, rm.MIN_LEN, 0xA60) for port in OVERRUN}
    bench.sync()
    bench.wait(GAP)

    # The honouring partner holds these while it sees the request
    tail = [send(HONOURING, 129, 0xA70) for _ in range(4)]
    bench.wait(2 * rm.PARTNER_DELAY)

    # While held, drops and pause as the model has them
    bench.read_counters(node_seq=False)
    for port in range(rm.NUM_EDGE):
        bench.rd(rm.port_reg(port, PAUSE_REQ))
    snapshot = {}
    bench.action(lambda model: snapshot.update(
        head={port: model.pair_head.get((port, CLASS_OF[port]), 0)
              for port in (*IGNORING, HONOURING)},
        dropped={port: model.counters[port]["DROP_ADMIT"] for port in range(rm.NUM_PORTS)},
        guaranteed=model.guar_used[CLASS_OF[RING]],
        shared=model.shared_used))

    # Full-rate readers drain the held frames
    bench.release(HELD)
    bench.pause(PAUSED, 0x00)
    bench.stim.ready(PAUSED, "on")
    bench.sync()
    bench.drain()
    bench.read_counters(node_seq=False)
    for port in range(rm.NUM_EDGE):
        bench.rd(rm.port_reg(port, PAUSE_REQ))

    # The block carries on: a round below XOFF from every source that overran
    after = [send(port, rng.randint(rm.MIN_LEN, 2 * rm.CELL_BYTES), 0xA80)
             for port in OVERRUN for _ in range(8)]
    bench.settle(node_seq=False)
    bench.run()

    log = bench.log
    model = bench.model
    problems = bench.problems
    delivered = {rx.data for port in range(rm.NUM_PORTS) for rx in sent_frames(log, port)}

    # The scenario the model sees
    if snapshot["shared"] != SHARED_SIZE:
        problems.append(f"shared pool at {snapshot['shared']} while held, not full")
    if snapshot["guaranteed"] != GUARANTEED:
        problems.append(f"model: guaranteed pool of class {CLASS_OF[RING]} at "
                        f"{snapshot['guaranteed']} while held, not full")
    for port in OVERRUN:
        if port in IGNORING and snapshot["head"][port] != HEAD_PAIR:
            problems.append(f"model: pair of port {port} holds {snapshot['head'][port]} headroom "
                            f"cells, not the cap")
        if snapshot["dropped"][port] < 2:
            problems.append(f"model: port {port} dropped {snapshot['dropped'][port]} frames")
        if port in exact and exact[port] not in delivered:
            problems.append(f"port {port}: the frame that fills its pool exactly was lost")
        if over[port] in delivered:
            problems.append(f"port {port}: the frame past the cap was delivered")
    if snapshot["head"][HONOURING] != HEAD_PAIR:
        problems.append(f"model: honouring pair holds {snapshot['head'][HONOURING]} headroom "
                        f"cells, not the cap")
    for port in (HONOURING, *BACKGROUND):
        if snapshot["dropped"][port]:
            problems.append(f"model drops {snapshot['dropped'][port]} frames of port {port}")

    # Nothing lost from the honouring partner, and its tail held back until the release
    lost = [data for data in honoured + tail if data not in delivered]
    if lost:
        problems.append(f"{len(lost)} frames of the honouring port lost")
    spans = pause_intervals(pause_changes(log, HONOURING), CLASS_OF[HONOURING], log.done)
    first = log.completed(HONOURING, 0)
    if not spans or first is None:
        problems.append(f"honouring port paused in {spans}")
    else:
        rise = spans[0][0]
        if not first.first <= rise <= first.first + RISE_LIMIT:
            problems.append(f"honouring pair paused at {rise}, first beat at {first.first}")
        starts = [record.first for record in log.txq if record.port == HONOURING
                  and record.index >= len(pattern)]
        if starts and min(starts) < spans[0][1]:
            problems.append(f"honouring partner sent its tail at {min(starts)}, pause released "
                            f"at {spans[0][1]}")
        figure("pause_overrun_honouring_rise", rise - first.first, "cycles after the first beat")

    # Pause changes as the model has them, and none left after the drain
    for port in range(rm.NUM_EDGE):
        seen = [mask for _, mask in pause_changes(log, port)]
        if seen != model.pause_history[port]:
            problems.append(f"port {port} pause changes {seen}, model {model.pause_history[port]}")
    missing_after = [data for data in after if data not in delivered]
    if missing_after:
        problems.append(f"{len(missing_after)} frames of the round after the drain lost")

    figure("pause_overrun_dropped", {port: snapshot["dropped"][port] for port in OVERRUN},
           "frames per source")
    figure("pause_overrun_frames", sum(number.values()) + 90, "frames")
    figure("pause_overrun_cycles", log.done, "cycles")
    bench.finish()


# Readers that run slowly

SLOW_SOURCES = {0: (6, 1 << HELD), 1: (5, 1 << HELD | 1 << PAUSED), 2: (6, 1 << HELD),
                RING: (5, 1 << HELD)}
SLOW_HONOURED = (6, 1 << PAUSED)


def test_sources_ignore_pause_slow_readers():
    """The same sources against readers that keep running below the rate they are fed: port
    4 at 1 Gb/s and port 5 taking a beat in about one cycle of four. The model has no timing,
    so it cannot say which frames find the pools full here. What the specification fixes
    still holds: every frame missing at egress is counted once in DROP_ADMIT of its source
    and DROP_CLASS of its class, the partner that honours pause loses nothing, frames leave
    whole and in order, and the block drains and carries on."""
    rng = random.Random(53)
    bench = Bench("pause_overrun_slow", seed=53)
    for port in (*IGNORING, HONOURING):
        bench.port_cfg(port, rm.PORT_CTRL, CTRL | rm.PAUSE_EN)
    for port in OVERRUN:
        bench.pace(port, "full")
    bench.stim.partner(HONOURING, rm.PARTNER_DELAY)
    for port in range(rm.NUM_PORTS):
        bench.stim.ready(port, "line")
    bench.stim.ready(PAUSED, "rand", 25)
    bench.wait(400)

    sent = {}
    honoured = Load()
    for index in range(150):
        for port, (cls, dest) in SLOW_SOURCES.items():
            if index < 60:
                data = lossless(cls, rng.randint(rm.MIN_LEN, 1524), port, index, 0xB10)
                bench.tx(port, data, dest)
                sent[data] = (port, cls, dest)
        cls, dest = SLOW_HONOURED
        data = lossless(cls, rng.randint(rm.MIN_LEN, 1524), HONOURING, index, 0xB20)
        bench.tx(HONOURING, data, dest, prio=cls)
        honoured.add(HONOURING, data, dest, cls, cls)
        sent[data] = (HONOURING, cls, dest)
        if index < 40:
            data = frames.plain(rng.randint(rm.MIN_LEN, 7 * rm.CELL_BYTES), 7, index, tag=0xB30)
            bench.tx(7, data, 1 << 6)
            sent[data] = (7, 0, 1 << 6)
    bench.sync()
    bench.drain()
    marks = final_reads(bench)

    # The block carries on once drained
    after = []
    for port, (cls, dest) in SLOW_SOURCES.items():
        for index in range(8):
            data = lossless(cls, rng.randint(rm.MIN_LEN, 2 * rm.CELL_BYTES), port, 1000 + index,
                            0xB40)
            bench.tx(port, data, dest)
            after.append(data)
    bench.sync()
    bench.drain()
    bench.run()

    log = bench.log
    problems = list(bench.problems) + sim.check_aborts(log)

    def value(key):
        return log.apb[marks[key]].data

    # Whole frames, each once, in order per source, only those sent
    ends = {}
    delivered = {}
    for port in range(rm.NUM_PORTS):
        out = [rx.data for rx in sent_frames(log, port)]
        for data in out:
            delivered.setdefault(data, set()).add(port)
        strangers = [data for data in out if data not in sent and data not in after]
        if strangers:
            problems.append(f"port {port}: {len(strangers)} frames never sent")
        for source in range(rm.NUM_PORTS):
            stream = [data for data, (src, _, dest) in sent.items()
                      if src == source and dest >> port & 1]
            seen = [data for data in out if data in set(stream)]
            if len(set(seen)) != len(seen) or not check_subsequence(stream, seen):
                problems.append(f"port {port}: frames of port {source} repeated or out of order")
        ends[port] = max((rx.last for rx in sent_frames(log, port)), default=0)

    # Every missing frame counted once for its source and its class
    missing = Counter()
    missing_class = Counter()
    for data, (source, cls, dest) in sent.items():
        ports = delivered.get(data, set())
        wanted = {port for port in range(rm.NUM_PORTS) if dest >> port & 1}
        if not ports:
            missing[source] += 1
            missing_class[cls] += 1
        elif ports != wanted:
            problems.append(f"frame of port {source} left on {sorted(ports)}, sent to "
                            f"{sorted(wanted)}")
    for port in range(rm.NUM_PORTS):
        count = sum(1 for source, _, _ in sent.values() if source == port)
        if value((port, "RX_FRAMES")) != count:
            problems.append(f"RX_FRAMES[{port}] {value((port, 'RX_FRAMES'))}, sent {count}")
        if value((port, "DROP_ADMIT")) != missing[port]:
            problems.append(f"DROP_ADMIT[{port}] {value((port, 'DROP_ADMIT'))}, {missing[port]} "
                            f"frames missing")
        for name in ("DROP_ERROR", "DROP_FRAMING", "DROP_LONG", "DROP_NODEST", "TX_DROP"):
            if value((port, name)):
                problems.append(f"{name}[{port}] {value((port, name))}")
        left = len(sent_frames(log, port, before=log.apb[marks["STATUS"]].cycle))
        if value((port, "TX_FRAMES")) != left:
            problems.append(f"TX_FRAMES[{port}] {value((port, 'TX_FRAMES'))}, {left} left")
        if value((port, "PAUSE_REQ")):
            problems.append(f"PAUSE_REQ[{port}] {value((port, 'PAUSE_REQ')):02x} after the drain")
    for cls in range(rm.NUM_CLASSES):
        if value(("class", cls)) != missing_class[cls]:
            problems.append(f"DROP_CLASS[{cls}] {value(('class', cls))}, {missing_class[cls]} "
                            f"frames missing")
    if value("STATUS") >> 16 & 0xFFF != rm.NUM_CELLS:
        problems.append(f"FREE_CELLS {value('STATUS') >> 16 & 0xFFF} after the drain")

    # Losses where the specification allows them and nowhere else
    for port in OVERRUN:
        if not missing[port]:
            problems.append(f"port {port} lost nothing, so it never ran past its pools")
    for port in (HONOURING, 7):
        if missing[port]:
            problems.append(f"port {port} lost {missing[port]} frames")
    problems += partner_problems(bench, honoured, [HONOURING])
    if not pause_intervals(pause_changes(log, HONOURING), SLOW_HONOURED[0], log.done):
        problems.append("the honouring port never paused")
    lost_after = [data for data in after if data not in delivered]
    if lost_after:
        problems.append(f"{len(lost_after)} frames of the round after the drain lost")

    figure("pause_overrun_slow_lost", {port: missing[port] for port in OVERRUN},
           "frames per source")
    figure("pause_overrun_slow_honouring_pauses",
           len(pause_intervals(pause_changes(log, HONOURING), SLOW_HONOURED[0], log.done)),
           "episodes")
    figure("pause_overrun_slow_honouring_cells_after_xoff",
           arrival_after_xoff(bench, honoured, [(HONOURING, SLOW_HONOURED[0])]), "cells, most")
    figure("pause_overrun_slow_cycles", log.done, "cycles")
    assert not problems, "\n".join(problems[:40])
