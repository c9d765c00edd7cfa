# Register reads under traffic and back-to-back APB transfers

import random
from collections import defaultdict

import pytest

import kf_regmap as rm
import kftm_sim as sim
from conftest import Bench, register_name
from test_random import ETHERTYPES

BURST_CELLS = 360
STATIC_READS = (rm.ID, rm.VERSION, rm.RED_CTRL, rm.PRIO_CLASS, rm.LOSSLESS, rm.MAX_LEN,
                rm.SHARED_SIZE, rm.HEAD_PAIR, rm.XOFF, rm.XON, rm.GUAR_SIZE + 4 * 3)


def random_frame(bench, rng, port, index):
    """Queue one frame of a random kind and return the cells it can occupy. Frames with a
    partial tkeep are left out because their byte count is checked exactly."""
    kind = rng.choices(("good", "error", "runt", "long", "nodest", "cut"), (80, 4, 3, 3, 3, 2))[0]
    if kind == "runt":
        size = rng.randint(20, 59)
    elif kind == "long":
        size = rng.randint(1525, 1600)
    else:
        size = rng.choice((60, 64, 65, 96, 128, 129, 200, 384, 700, 1200, 1514, 1522, 1524))
    others = [dest for dest in range(rm.NUM_PORTS) if dest != port]
    if kind == "nodest":
        mask = 1 << port
    elif rng.random() < 0.3:
        mask = sum(1 << dest for dest in rng.sample(others, rng.randint(2, 9)))
    else:
        mask = 1 << rng.choice(others)
    pcp = rng.randrange(8) if rng.random() < 0.4 else None
    data = sim.make_frame(port, index, size, rng, mask & 0xFF, rng.choice(ETHERTYPES), pcp,
                          rng.randint(1, 4094))
    if kind == "cut":
        bench.cut(port, data, rng.randint(1, len(data) // 4 - 1), mask)
    else:
        bench.tx(port, data, mask, error=kind == "error")
    return -(-min(size, 1536) // rm.CELL_BYTES)


def counter_addresses():
    addrs = [rm.stat_reg(port, name) for port in range(rm.NUM_PORTS) for name in rm.PORT_COUNTERS]
    addrs += [rm.DROP_CLASS + 4 * cls for cls in range(rm.NUM_CLASSES)]
    return addrs + [addr for addr in rm.BLOCK_COUNTERS if addr != rm.DDT_OVERFLOW]


def wait_state_problems(log):
    return [problem for problem in sim.port_rule_problems(log) if "wait states" in problem]


# Reads under traffic

class TrafficReads:
    """Reads issued while frames flow, kept out of the bench replay and checked against
    bounds that hold at any cycle."""

    def __init__(self, bench):
        self.bench = bench
        self.marks = []

    def read(self, addr):
        self.bench.rd(addr, check=False)
        self.marks.append((len(self.bench.apb) - 1, addr))

    def sweep(self, rng, addrs):
        # Counter reads alternate with reads of fixed registers, with and without idle cycles
        for addr in addrs:
            self.read(addr)
            if rng.random() < 0.3:
                self.bench.rd(rng.choice(STATIC_READS))
            if rng.random() < 0.2:
                self.bench.wait(rng.randint(1, 3))

    def problems(self):
        bench = self.bench
        log = bench.log
        final = bench.model
        started_rx = defaultdict(list)
        for record in log.txq:
            frame = bench.stim.frame(record.port, record.index)
            started_rx[record.port].append((record.first, frame))
        started_tx = defaultdict(list)
        for record in log.rx:
            if not record.abort:
                started_tx[record.port].append((record.first, len(record.data)))
        problems = []
        previous = {}
        for mark, addr in self.marks:
            record = log.apb[mark]
            name = register_name(addr)
            if record.slverr:
                problems.append(f"{name} at {record.cycle}: pslverr")
                continue
            value = record.data
            if addr != rm.STATUS and addr in previous and value < previous[addr][1]:
                problems.append(f"{name} went back from {previous[addr][1]} (cycle "
                                f"{previous[addr][0]}) to {value} (cycle {record.cycle})")
            previous[addr] = (record.cycle, value)
            if addr == rm.STATUS:
                problems += self.status_problems(record, started_rx)
                continue
            if addr == rm.IRQ_STATUS:
                if value & ~final.irq_status:
                    problems.append(f"IRQ_STATUS {value:x} at {record.cycle}, {final.irq_status:x} "
                                    f"at the end with no clear")
                continue
            if rm.PORT_BASE <= addr < rm.STAT_BASE:
                if value:
                    problems.append(f"{name} {value:02x} at {record.cycle} with pause disabled")
                continue
            want, _ = final.apb_read(addr)
            if value > want:
                problems.append(f"{name} {value} at {record.cycle}, above its final {want}")
            port, offset = divmod(addr - rm.STAT_BASE, rm.STAT_STRIDE)
            if not 0 <= port < rm.NUM_PORTS:
                continue
            counter = rm.PORT_COUNTERS[offset // 4]
            # No frame is counted before its first beat
            if counter in ("RX_FRAMES", "RX_BYTES"):
                begun = [frame for first, frame in started_rx[port] if first <= record.cycle]
                limit = (len(begun) if counter == "RX_FRAMES" else
                         sum(min(len(frame.data), rm.RX_BYTES_CAP) for frame in begun))
            elif counter in ("TX_FRAMES", "TX_BYTES"):
                begun = [size for first, size in started_tx[port] if first <= record.cycle]
                limit = len(begun) if counter == "TX_FRAMES" else sum(begun)
            else:
                continue
            if value > limit:
                problems.append(f"{name} {value} at {record.cycle}, only {limit} begun by then")
        return problems

    def status_problems(self, record, started_rx):
        value = record.data
        problems = []
        if not value & 1:
            problems.append(f"STATUS.INIT_DONE clear at {record.cycle}")
        free = value >> 16 & 0xFFF
        begun = sum(-(-min(len(frame.data), 1536) // rm.CELL_BYTES)
                    for frames in started_rx.values() for first, frame in frames
                    if first <= record.cycle)
        if free > rm.NUM_CELLS or free < rm.NUM_CELLS - begun:
            problems.append(f"FREE_CELLS {free} at {record.cycle}, {begun} cells begun by then")
        if value & ~0x0FFF0001:
            problems.append(f"STATUS {value:08x} at {record.cycle} has bits outside its fields")
        return problems


@pytest.mark.parametrize("seed", [1, 2])
def test_reads_under_traffic(seed):
    rng = random.Random(1400 + seed)
    bench = Bench(f"apb_traffic_{seed}", seed)
    bench.wait(400)
    reads = TrafficReads(bench)
    counters = counter_addresses()
    status = [rm.STATUS, rm.IRQ_STATUS, rm.port_reg(rng.randrange(rm.NUM_EDGE), rm.PAUSE_REQ)]
    indexes = [0] * rm.NUM_PORTS
    for port in range(rm.NUM_PORTS):
        bench.pace(port, rng.choice(("line", "line", "full")))
        bench.stim.ready(port, "rand", rng.randint(40, 100))
    for burst in range(4):
        budget = BURST_CELLS
        while budget > 12:
            port = rng.randrange(rm.NUM_PORTS)
            budget -= random_frame(bench, rng, port, indexes[port])
            indexes[port] += 1
        for port in range(rm.NUM_PORTS):
            frames = bench.stim.frames[port]
            if frames and frames[-1].cut_beats:
                bench.tx(port, sim.make_frame(port, indexes[port], 64, rng, 0), dest=1)
                indexes[port] += 1

        # Sweeps until every port is idle, then exact values once the last frame has left
        for _ in range(6):
            addrs = counters + status * 8
            rng.shuffle(addrs)
            reads.sweep(rng, addrs)
        bench.sync()
        bench.drain(400)
        bench.read_counters(node_seq=False)
        bench.rd(rm.IRQ_STATUS)
    bench.run()
    bench.problems += reads.problems()
    bench.problems += wait_state_problems(bench.log)
    last_ingress = max(record.last for record in bench.log.txq)
    during = sum(1 for mark, _ in reads.marks if bench.log.apb[mark].cycle < last_ingress)
    assert during > 1000, f"only {during} reads while frames arrived"
    bench.finish()


# Back-to-back transfers

RW_GLOBALS = (rm.RED_CTRL, rm.IRQ_ENABLE, rm.GOOSE_TYPE, rm.SV_TYPE, rm.PTP_TYPE, rm.PRIO_CLASS,
              rm.LOSSLESS, rm.MAX_LEN, rm.DDT_TICK, rm.DDT_FORGET, rm.HOLDOFF, rm.SHARED_SIZE,
              rm.HEAD_SIZE, rm.HEAD_PAIR, rm.ALPHA, rm.XOFF, rm.XON, rm.GUAR_SIZE,
              rm.GUAR_SIZE + 28)
PORT_OFFSETS = (rm.PORT_CTRL, rm.FWD_MASK, rm.DEFAULT, rm.PFC_MAP_LO, rm.PFC_MAP_HI,
                rm.QUANTUM01, rm.QUANTUM67, rm.RED_ID, rm.PAUSE_REQ)
UNMAPPED = (0x02C, 0x0B8, 0x42C, 0x834, 0xC2C, 0xFFC, 0x002)


def random_value(rng, addr):
    """Mostly values the register keeps, sometimes one it refuses."""
    if addr == rm.MAX_LEN:
        return rng.choice((rng.randint(60, 1536), rng.randint(0, 2047)))
    if addr in (rm.XOFF, rm.XON):
        return rng.randint(0, 64)
    if addr == rm.DDT_TICK:
        return rng.choice((rng.randint(8, 200), 160000))
    if addr == rm.DDT_FORGET:
        return rng.randint(0, 255)
    offset = (addr - rm.PORT_BASE) % rm.PORT_STRIDE if addr >= rm.PORT_BASE else None
    if offset == rm.PORT_CTRL:
        return rng.getrandbits(7)
    if offset in (rm.QUANTUM01, rm.QUANTUM67):
        return rng.choice((rng.getrandbits(32), rng.randint(1, 4000) * 0x10001))
    return rng.getrandbits(32)


def gap(bench, rng):
    idle = rng.choice((0, 0, 0, 1, 2, 5))
    if idle:
        bench.wait(idle)


def test_back_to_back_random(bench):
    """Random writes, reads and counter clears, back to back or with idle cycles, all
    checked against the model in issue order."""
    rng = random.Random(1450)
    bench.wait(400)
    for port in range(rm.NUM_PORTS):
        for number in range(3):
            bench.tx(port, sim.make_frame(port, number, 100 + 40 * number, rng, 0),
                     dest=1 << (port + 1 + number) % rm.NUM_PORTS)
    bench.sync()
    bench.drain(400)
    ports = (0, 1, 7, 8, 9)
    targets = list(RW_GLOBALS) + [rm.port_reg(port, offset) for port in ports
                                  for offset in PORT_OFFSETS]
    counters = [rm.stat_reg(port, name) for port in range(rm.NUM_PORTS)
                for name in ("RX_FRAMES", "RX_BYTES", "TX_FRAMES", "TX_BYTES")]
    counters += [rm.DROP_CLASS, rm.DUP_DISCARD]
    for _ in range(700):
        kind = rng.choices(("write_read", "write_other", "clear", "w1c", "unmapped", "strobe"),
                           (40, 20, 15, 5, 10, 10))[0]
        if kind == "write_read":
            addr = rng.choice(targets)
            bench.cfg(addr, random_value(rng, addr))
            gap(bench, rng)
            bench.rd(addr)
        elif kind == "write_other":
            addr, other = rng.sample(targets, 2)
            bench.cfg(addr, random_value(rng, addr))
            gap(bench, rng)
            bench.rd(other)
            gap(bench, rng)
            bench.rd(addr)
        elif kind == "clear":
            addr = rng.choice(counters)
            bench.rd(addr)
            gap(bench, rng)
            bench.cfg(addr, rng.getrandbits(32), rng.choice((0xF, 0x0, 0x1)))
            gap(bench, rng)
            bench.rd(addr)
            bench.rd(rng.choice(counters))
        elif kind == "w1c":
            bench.cfg(rm.IRQ_STATUS, rng.getrandbits(4))
            gap(bench, rng)
            bench.rd(rm.IRQ_STATUS)
        elif kind == "unmapped":
            bench.rd(rng.choice(UNMAPPED))
            bench.rd(rng.choice(targets))
            bench.cfg(rng.choice(UNMAPPED), rng.getrandbits(32))
            bench.rd(rng.choice(counters))
        else:
            addr = rng.choice(targets)
            bench.cfg(addr, random_value(rng, addr), rng.randint(0, 15))
            gap(bench, rng)
            bench.rd(addr)
    bench.run()
    bench.problems += wait_state_problems(bench.log)
    bench.finish()


def test_back_to_back_dependent_writes(bench):
    """Writes whose acceptance depends on the write just before, back to back and with idle
    cycles, each followed by reads of both registers."""
    bench.wait(400)
    for idle in (0, 1, 3):
        def pause():
            if idle:
                bench.wait(idle)

        # XON above the old XOFF is kept only once the new XOFF is in
        bench.cfg(rm.XOFF, 40)
        pause()
        bench.cfg(rm.XON, 30)
        pause()
        bench.cfg(rm.XOFF, 25)
        bench.rd(rm.XOFF)
        bench.rd(rm.XON)
        bench.cfg(rm.XON, 16)
        pause()
        bench.cfg(rm.XOFF, 24)
        pause()
        bench.cfg(rm.XON, 30)
        bench.rd(rm.XON)
        bench.rd(rm.XOFF)

        # DDT_TICK * (255 - DDT_FORGET) must stay at 2,048 or more
        bench.cfg(rm.DDT_TICK, 100)
        pause()
        bench.cfg(rm.DDT_FORGET, 240)
        pause()
        bench.cfg(rm.DDT_FORGET, 234)
        bench.rd(rm.DDT_FORGET)
        pause()
        bench.cfg(rm.DDT_TICK, 10)
        bench.rd(rm.DDT_TICK)
        bench.cfg(rm.DDT_FORGET, 200)
        pause()
        bench.cfg(rm.DDT_TICK, 160000)
        bench.rd(rm.DDT_TICK)
        bench.rd(rm.DDT_FORGET)

        # Refused PAUSE_EN on a ring port leaves the write before it in place
        for port in (8, 9):
            addr = rm.port_reg(port, rm.PORT_CTRL)
            bench.cfg(addr, rm.RX_EN | rm.TX_EN | rm.VLAN_STRIP << rm.VLAN_SHIFT)
            pause()
            bench.cfg(addr, rm.RX_EN | rm.TX_EN | rm.PAUSE_EN)
            bench.rd(addr)
            bench.rd(rm.port_reg(port - 1, rm.PORT_CTRL))
            bench.cfg(addr, rm.RX_EN | rm.TX_EN | rm.TRUST)
            pause()
            bench.rd(addr)

        # One field of a register, then the neighbour port's copy of it
        for port in (0, 8):
            bench.cfg(rm.port_reg(port, rm.QUANTUM23), 0x0523_0456)
            pause()
            bench.cfg(rm.port_reg(port, rm.QUANTUM23), 0x0777, 0x3)
            bench.rd(rm.port_reg(port, rm.QUANTUM23))
            bench.cfg(rm.port_reg(port, rm.QUANTUM23), 0, 0xC)
            pause()
            bench.rd(rm.port_reg(port, rm.QUANTUM23))
            bench.rd(rm.port_reg(port + 1, rm.QUANTUM23))
            bench.cfg(rm.port_reg(port, rm.QUANTUM23), 0x0600_0600)
            pause()
            bench.rd(rm.port_reg(port, rm.QUANTUM23))
    bench.run()
    bench.problems += wait_state_problems(bench.log)
    bench.finish()


def test_counter_clear_back_to_back(bench):
    """A counter read, cleared and read again in consecutive transfers while its neighbours
    keep their counts, after frames have been counted."""
    rng = random.Random(1460)
    bench.wait(400)
    for number in range(6):
        bench.tx(2, sim.make_frame(2, number, 64 + 100 * number, rng, 0), dest=1 << 5)
    bench.tx(2, sim.make_frame(2, 6, 80, rng, 0), dest=1 << 5, error=True)
    bench.sync()
    bench.drain(400)
    for idle in (0, 1, 2):
        for port, name in ((2, "RX_FRAMES"), (2, "RX_BYTES"), (5, "TX_FRAMES"), (5, "TX_BYTES"),
                           (2, "DROP_ERROR")):
            addr = rm.stat_reg(port, name)
            neighbours = (addr - 4, addr + 4)
            bench.rd(addr)
            bench.rd(neighbours[0])
            bench.cfg(addr, 0)
            if idle:
                bench.wait(idle)
            bench.rd(addr)
            bench.rd(neighbours[1])
            bench.rd(addr)
        bench.tx(2, sim.make_frame(2, 10 + idle, 300, rng, 0), dest=1 << 5)
        bench.tx(2, sim.make_frame(2, 20 + idle, 90, rng, 0), dest=1 << 5, error=True)
        bench.sync()
        bench.drain(400)
    bench.settle()
    bench.run()
    bench.problems += wait_state_problems(bench.log)
    bench.finish()
