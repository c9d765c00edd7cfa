# Unicast frame path at every stream size

import random

import pytest

import frames
import kf_regmap as rm
from conftest import PACINGS, Miss

SIZES = list(range(60, 1525))
CHUNKS = 4


def chunk(index):
    return SIZES[index::CHUNKS]


def unicast_traffic(bench, sizes, seed, tag):
    """Every port sends at once; in each round the ports form a permutation, so no egress is oversubscribed."""
    rng = random.Random(seed)
    per_port = [sizes[port :: rm.NUM_PORTS] for port in range(rm.NUM_PORTS)]
    rounds = max(len(group) for group in per_port)
    for number in range(rounds):
        shift = 1 + number % (rm.NUM_PORTS - 1)
        for port in range(rm.NUM_PORTS):
            if number >= len(per_port[port]):
                continue
            size = per_port[port][number]
            vlan = (rng.randrange(8), rng.randrange(1, 4095)) if rng.random() < 0.5 else None
            data = frames.plain(size, port, number, tag=tag, vlan=vlan)
            bench.tx(port, data, 1 << (port + shift) % rm.NUM_PORTS)


@pytest.mark.parametrize("index", range(CHUNKS))
def test_unicast_sweep(bench, index):
    bench.cfg(rm.HOLDOFF, 0)
    unicast_traffic(bench, chunk(index), seed=100 + index, tag=index)
    bench.settle()
    bench.run()
    assert sum(len(sent) for sent in bench.model.expected().values()) == len(chunk(index))
    bench.check_no_stall()
    bench.finish()


@pytest.mark.parametrize("index", range(2))
def test_unicast_sweep_full_rate(bench, index):
    # one beat per cycle on every port, every size in two runs
    bench.cfg(rm.HOLDOFF, 0)
    bench.pace_all("full")
    sizes = SIZES[index::2]
    unicast_traffic(bench, sizes, seed=300 + index, tag=0x10 + index)
    bench.settle()
    bench.run()
    bench.finish()
    assert sum(len(sent) for sent in bench.model.expected().values()) == len(sizes)


def test_unicast_full_rate(bench):
    bench.cfg(rm.HOLDOFF, 0)
    bench.pace_all("full")
    sizes = [60, 61, 62, 63, 64, 65, 127, 128, 129, 255, 256, 257, 1000, 1523, 1524] * 4
    unicast_traffic(bench, sizes, seed=7, tag=0x20)
    bench.settle()
    bench.run()
    bench.finish()


def test_interlinks_mode_off_default_holdoff(bench):
    # with RED_CTRL.MODE off the hold-off does not apply, so interlinks get frames at once
    for number, size in enumerate((60, 333, 1524)):
        bench.tx(0, frames.plain(size, 0, number, tag=0x30), 0x300)
        bench.tx(9, frames.plain(size, 9, number, tag=0x30), 0x101)
    bench.settle()
    bench.run()
    bench.finish()
    assert len(bench.model.expected()[8]) == 6


def test_forward_mask(bench):
    # FWD_MASK and the own-port bit trim a broadcast destination
    bench.port_cfg(3, rm.FWD_MASK, 0x0F0)
    for number in range(6):
        bench.tx(3, frames.plain(100 + number, 3, number, tag=0x31), 0x3FF)
        bench.tx(4, frames.plain(100 + number, 4, number, tag=0x31), 0x01F)
    bench.settle()
    bench.run()
    bench.finish()
    expected = bench.model.expected()
    assert [len(expected[port]) for port in range(rm.NUM_PORTS)] == [6] * 8 + [0, 0]


@pytest.mark.parametrize("pacing", ["line", "mac"])
def test_lossless_latency_idle_ports(bench, pacing):
    # A GOOSE frame leaves every idle egress port within 40 cycles of its last byte in.
    # The pacing sets only the ingress MACs.
    bench.cfg(rm.HOLDOFF, 0)
    bench.pace_all(PACINGS[pacing][0])
    sent = {}
    for source in (0, 4, 8, 9):
        for number, size in enumerate((98, 300, 1524)):
            data = frames.goose(size if size > 98 else None, source, number)
            bench.tx(source, data, 0x3FF)
            sent[data] = (source, number)
            bench.sync()
            bench.drain(200)
    bench.settle()
    bench.run()
    bench.check_pacing(pacing)
    done = {(record.port, record.index): record.last for record in bench.log.txq}
    for record in bench.log.rx:
        if record.abort or record.data not in sent:
            continue
        source, number = sent[record.data]
        delay = record.first - done[(source, number)]
        if delay > 40:
            bench.problems.append(Miss("latency", f"port {source} frame {number} to port "
                                                  f"{record.port}: {delay} cycles"))
    bench.finish()


def test_port_settings_sampled_at_first_beat(bench):
    # FWD_MASK and RX_EN written in the middle of a frame apply from the next frame
    first = frames.plain(1500, 0, 0, tag=0x32)
    bench.tx(0, first, 0x002)
    bench.stim.beat(0, 100)
    bench.port_cfg(0, rm.FWD_MASK, 0x3FD)
    bench.tx(0, frames.plain(300, 0, 1, tag=0x32), 0x002)
    bench.sync()
    third = frames.plain(1500, 0, 2, tag=0x32)
    bench.tx(0, third, 0x006)
    bench.stim.beat(0, 100)
    bench.port_cfg(0, rm.PORT_CTRL, rm.TX_EN | rm.TRUST)
    bench.tx(0, frames.plain(300, 0, 3, tag=0x32), 0x004)
    bench.settle()
    bench.run()
    bench.finish()
    assert bench.model.expected()[1] == [first]
    assert bench.model.expected()[2] == [third]
    assert bench.model.counters[0]["RX_FRAMES"] == 3
    assert bench.model.counters[0]["DROP_NODEST"] == 1
