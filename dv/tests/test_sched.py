# Strict priority, deficit round robin, pause per queue and flush

import random

import frames
import kf_regmap as rm

CTRL = rm.RX_EN | rm.TX_EN | rm.TRUST


def fill(bench, source, port, classes, per_class, sizes, seed, tag):
    """Frames of the given classes (PCP = class with the reset class map) in a shuffled order."""
    rng = random.Random(seed)
    order = [cls for cls in classes for _ in range(per_class)]
    rng.shuffle(order)
    for number, cls in enumerate(order):
        bench.tx(source, frames.plain(rng.choice(sizes), source, number, tag=tag, vlan=(cls, 10)), 1 << port)


def quanta(bench, port, values):
    for pair in range(4):
        low, high = values[2 * pair], values[2 * pair + 1]
        bench.port_cfg(port, rm.QUANTUM01 + 4 * pair, high << 16 | low)


def test_strict_priority_released(bench):
    bench.cfg(rm.LOSSLESS, 0xE0)
    bench.pause(4, 0xFF)
    fill(bench, 0, 4, range(8), 3, (64, 300, 1200), seed=1, tag=0x80)
    bench.sync()
    bench.pause(4, 0x00)
    bench.settle()
    bench.run()
    bench.finish(strict_ports=(4,))
    order = [record.cls for record in bench.model.expected_records()[4]]
    assert order[:9] == [7, 7, 7, 6, 6, 6, 5, 5, 5]


def test_dwrr_quanta(bench):
    bench.cfg(rm.LOSSLESS, 0x00)
    # Weights 700 : 3000 : 1536 : 256 : 300, scaled by four to the legal range, with twice
    # the frames so that every class still takes several turns
    quanta(bench, 5, (2800, 12000, 6144, 6144, 1024, 6144, 6144, 1200))
    bench.pause(5, 0xFF)
    fill(bench, 1, 5, (0, 1, 4, 7), 20, (60, 200, 640, 1100, 1524), seed=2, tag=0x81)
    fill(bench, 2, 5, (3,), 12, (500,), seed=3, tag=0x82)
    bench.sync()
    bench.pause(5, 0x00)
    bench.settle()
    bench.run()
    bench.finish(strict_ports=(5,))


def test_dwrr_default_quanta_with_lossless(bench):
    # reset quanta and lossless classes 5 and 6 mixed with round robin classes
    bench.pause(3, 0xFF)
    fill(bench, 0, 3, range(8), 4, (60, 512, 1524), seed=4, tag=0x83)
    bench.sync()
    bench.pause(3, 0x00)
    bench.settle()
    bench.run()
    bench.finish(strict_ports=(3,))


def test_saturated_by_tready(bench):
    # A 1,524-byte frame is taken first and stalls on tready, the rest queue behind it.
    port = 6
    bench.cfg(rm.LOSSLESS, 0x60)
    # Weights 1000 : 2000 : 500 : 1536 : 800, scaled so that the smallest is the minimum
    quanta(bench, port, (2048, 4096, 1024, 3146, 3146, 3146, 3146, 1638))
    bench.stim.ready(port, "off")
    bench.tx(0, frames.plain(1524, 0, 999, tag=0x84), 1 << port)
    bench.sync()
    bench.wait(200)
    bench.action(lambda model: model.hold(port, True))
    fill(bench, 1, port, range(8), 10, (60, 333, 900), seed=5, tag=0x85)
    bench.sync()
    bench.release(port)
    bench.settle()
    bench.run()
    bench.finish(strict_ports=(port,))


def test_pause_per_queue_through_pfc_map(bench):
    # Classes 0 and 1 ride wire priority 3, class 1 also rides 5. Pausing 3 holds both,
    # then pausing only 5 releases class 0 and still holds class 1.
    port = 2
    bench.cfg(rm.LOSSLESS, 0x00)
    bench.port_cfg(port, rm.PFC_MAP_LO, 0x00_01_28_08)
    bench.port_cfg(port, rm.PFC_MAP_HI, 0x00000000)
    bench.pause(port, 0x08)
    fill(bench, 0, port, (0, 1, 2, 6), 4, (80, 700), seed=6, tag=0x86)
    bench.sync()
    bench.drain()
    first = bench.pause(port, 0x20)
    bench.sync()
    bench.drain()
    second = bench.pause(port, 0x00)
    bench.settle()
    bench.run()
    bench.finish(strict_ports=(port,))

    records = [record for record in bench.log.rx if record.port == port and not record.abort]
    classes = {record.data: record.cls for record in bench.model.expected_records()[port]}
    problems = []
    for record in records:
        cls = classes.get(record.data)
        if cls in (0, 1) and record.first < bench.cycle_of(first):
            problems.append(f"class {cls} frame left at {record.first} while priority 3 was paused")
        if cls == 1 and record.first < bench.cycle_of(second):
            problems.append(f"class 1 frame left at {record.first} while priority 5 was paused")
    assert not problems, "\n".join(problems)


def test_pause_spares_frame_in_flight(bench):
    # Pausing every priority while a frame is leaving lets it finish and holds the next one.
    port = 4
    first = frames.plain(1500, 0, 0, tag=0x89)
    second = frames.plain(1500, 0, 1, tag=0x89)
    bench.tx(0, first, 1 << port)
    bench.tx(0, second, 1 << port)
    bench.stim.rxbeat(port, 50)
    paused = bench.pause(port, 0xFF)
    bench.sync()
    bench.wait(3000)
    released = bench.pause(port, 0x00)
    bench.settle()
    bench.run()
    bench.finish(strict_ports=(port,))
    records = [record for record in bench.log.rx if record.port == port and not record.abort]
    assert [record.data for record in records] == [first, second]
    assert records[0].last > bench.cycle_of(paused), "the first frame ended before the pause, so nothing was tested"
    assert records[1].first > bench.cycle_of(released)


def test_tx_disable_flushes(bench):
    port = 7
    bench.pause(port, 0xFF)
    for number in range(5):
        bench.tx(0, frames.plain(100 + 200 * number, 0, number, tag=0x87, vlan=(number, 3)), 1 << port)
    bench.tx(1, frames.plain(500, 1, 0, tag=0x87), 1 << port | 1 << 3)
    bench.sync()
    bench.drain()
    bench.rd(rm.STATUS)
    bench.port_cfg(port, rm.PORT_CTRL, CTRL & ~rm.TX_EN)
    bench.pause(port, 0x00)
    bench.sync()
    bench.drain()
    bench.read_counters([0, 1, 3, port])
    for number in range(3):
        bench.tx(2, frames.plain(64 + number, 2, number, tag=0x88), 1 << port)
    bench.sync()
    bench.drain()
    bench.read_counters([2, port])
    bench.port_cfg(port, rm.PORT_CTRL, CTRL)
    for number in range(2):
        bench.tx(2, frames.plain(80 + number, 2, 10 + number, tag=0x88), 1 << port)
    bench.settle()
    bench.run()
    bench.finish()
    assert bench.model.counters[port]["TX_FLUSH"] == 9
    assert len(bench.model.expected()[port]) == 2
