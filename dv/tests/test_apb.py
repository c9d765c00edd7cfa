"""APB register access: reset values, strobes, unmapped addresses, refused writes, W1C."""

import random
import sys
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parents[1] / sub) for sub in ("top", "model")]

import kf_regmap as rm  # noqa: E402
import kftm_sim as sim  # noqa: E402
from kf_model import TmModel  # noqa: E402

INIT_WAIT = 1000


def mapped_registers():
    regs = rm.global_registers()
    for port in range(rm.NUM_PORTS):
        regs.update(rm.port_registers(port))
    return regs


def counter_addresses():
    addrs = [rm.STAT_BASE + rm.STAT_STRIDE * port + 4 * index
             for port in range(rm.NUM_PORTS) for index in range(len(rm.PORT_COUNTERS))]
    addrs += [rm.DROP_CLASS + 4 * cls for cls in range(rm.NUM_CLASSES)]
    return addrs + sorted(rm.BLOCK_COUNTERS)


def unmapped_addresses():
    taken = set(mapped_registers()) | set(counter_addresses())
    candidates = [0x02C, 0x03C, 0x04C, 0x07C, 0x0B8, 0x0FC, 0x3FC, 0x428, 0x43C, 0x67C, 0x680,
                  0x7FC, 0x834, 0x83C, 0xA7C, 0xA80, 0xC2C, 0xFFC, 0x001, 0x002, 0x403, 0x80E]
    for port in (0, 9):
        candidates += [rm.port_reg(port, offset) for offset in range(0x28, 0x40, 4)]
        candidates += [rm.STAT_BASE + rm.STAT_STRIDE * port + offset for offset in range(0x34, 0x40, 4)]
    return sorted({addr for addr in candidates if addr not in taken})


def replay(stim, log, model):
    """Check every APB result in the log against the model, in order."""
    problems = []
    requests = [line.split() for line in stim.lines if line.split()[:1] in (["cfg"], ["rd"])]
    results = [record for record in log.apb if record.cycle > log.resets[0].last]
    assert len(requests) == len(results), "APB log incomplete"
    for request, record in zip(requests, results):
        addr = int(request[1], 16)
        assert record.addr == addr
        if request[0] == "cfg":
            strb = int(request[3], 16) if len(request) > 3 else 0xF
            want = model.apb_write(addr, int(request[2], 16), strb)
            if record.slverr != want:
                problems.append(f"write {addr:03x}={request[2]} strb {strb:x}: "
                                f"pslverr {int(record.slverr)}, expected {int(want)}")
        else:
            data, slverr = model.apb_read(addr)
            if (record.data, record.slverr) != (data, slverr):
                problems.append(f"read {addr:03x}: {record.data:08x}/{int(record.slverr)}, "
                                f"expected {data:08x}/{int(slverr)}")
    return problems


def run_checked(stim, name):
    stim.end()
    log = sim.run(stim, name)
    model = TmModel()
    problems = replay(stim, log, model) + sim.port_rule_problems(log)
    return log, model, problems


def test_reset_values():
    stim = sim.Stim()
    stim.wait(INIT_WAIT)
    for addr in sorted(mapped_registers()) + counter_addresses():
        stim.rd(addr)
    log, _, problems = run_checked(stim, "apb_reset_values")
    assert not problems, "\n".join(problems)


def test_write_read_strobes():
    rng = random.Random(11)
    regs = mapped_registers()
    stim = sim.Stim()
    stim.wait(INIT_WAIT)
    for addr in sorted(regs):
        for strb in (0xF, 0x1, 0x2, 0x4, 0x8, 0x5, 0xA, 0x0):
            stim.cfg(addr, rng.getrandbits(32), strb)
            stim.rd(addr)
        stim.cfg(addr, regs[addr].reset)
        stim.rd(addr)
    log, _, problems = run_checked(stim, "apb_strobes")
    assert not problems, "\n".join(problems)


def test_unmapped_addresses():
    stim = sim.Stim()
    stim.wait(INIT_WAIT)
    for addr in unmapped_addresses():
        stim.rd(addr)
        stim.cfg(addr, 0xFFFFFFFF)
        stim.rd(addr)
    for addr in sorted(mapped_registers()):
        stim.rd(addr)
    log, _, problems = run_checked(stim, "apb_unmapped")
    assert not problems, "\n".join(problems)


def test_refused_writes():
    stim = sim.Stim()
    stim.wait(INIT_WAIT)
    ctrl = rm.RX_EN | rm.TX_EN | rm.TRUST
    for port in range(rm.NUM_PORTS):
        addr = rm.port_reg(port, rm.PORT_CTRL)
        stim.cfg(addr, ctrl | rm.PAUSE_EN)
        stim.rd(addr)
        stim.cfg(addr, ctrl | 3 << rm.VLAN_SHIFT)
        stim.rd(addr)
        stim.cfg(addr, ctrl | rm.PAUSE_EN | rm.VLAN_STRIP << rm.VLAN_SHIFT, 0x2)
        stim.rd(addr)
        stim.cfg(addr, ctrl | rm.VLAN_STRIP << rm.VLAN_SHIFT | rm.PCP_REMARK)
        stim.rd(addr)
    values = {
        rm.RED_CTRL: (3, 1, 2, 0, 7),
        rm.MAX_LEN: (59, 1537, 2047, 0, 60, 1536, 1524),
        rm.DDT_FORGET: (0, 254, 255, 253, 1, 200),
        rm.ALPHA: (7, 0, 6, 3),
        rm.XOFF: (15, 16, 30),
        rm.XON: (0, 0x1000, 31, 30, 1, 16),
    }
    for addr, data in values.items():
        for value in data:
            stim.cfg(addr, value)
            stim.rd(addr)
    stim.cfg(rm.MAX_LEN, 0x100, 0x1)
    stim.rd(rm.MAX_LEN)
    log, _, problems = run_checked(stim, "apb_refused")
    assert not problems, "\n".join(problems)


def test_interrupt_status_w1c():
    rng = random.Random(5)
    stim = sim.Stim()
    stim.wait(INIT_WAIT)
    stim.rd(rm.IRQ_STATUS)
    stim.rd(rm.IRQ_ENABLE)
    stim.cfg(rm.IRQ_ENABLE, rm.IRQ_INIT_DONE)
    stim.wait(10)
    stim.cfg(rm.IRQ_STATUS, 0)
    stim.cfg(rm.IRQ_STATUS, rm.IRQ_INIT_DONE, 0x2)
    stim.rd(rm.IRQ_STATUS)
    stim.wait(10)
    stim.cfg(rm.IRQ_STATUS, rm.IRQ_INIT_DONE)
    stim.rd(rm.IRQ_STATUS)
    stim.wait(10)

    # An errored frame raises DROP
    stim.cfg(rm.IRQ_ENABLE, rm.IRQ_DROP)
    stim.tx(1, sim.make_frame(1, 0, 80, rng, dest_port=2), dest=1 << 2, error=True)
    stim.sync()
    stim.drain(200)
    stim.rd(rm.IRQ_STATUS)
    stim.rd(rm.stat_reg(1, "DROP_ERROR"))
    stim.rd(rm.stat_reg(1, "RX_FRAMES"))
    stim.cfg(rm.IRQ_STATUS, rm.IRQ_DROP)
    stim.rd(rm.IRQ_STATUS)
    stim.cfg(rm.stat_reg(1, "DROP_ERROR"), 0x1234)
    stim.rd(rm.stat_reg(1, "DROP_ERROR"))
    stim.rd(rm.stat_reg(1, "RX_FRAMES"))
    stim.wait(10)
    stim.end()
    log = sim.run(stim, "apb_w1c")

    model = TmModel()
    problems = []
    requests = [line.split() for line in stim.lines if line.split()[:1] in (["cfg"], ["rd"])]
    results = [record for record in log.apb if record.cycle > log.resets[0].last]
    assert len(requests) == len(results), "APB log incomplete"
    irq_expected = [model.irq()]
    for request, record in zip(requests, results):
        addr = int(request[1], 16)
        if request[0] == "cfg":
            strb = int(request[3], 16) if len(request) > 3 else 0xF
            if record.slverr != model.apb_write(addr, int(request[2], 16), strb):
                problems.append(f"write {addr:03x}: pslverr {int(record.slverr)}")
        else:
            data, slverr = model.apb_read(addr)
            if (record.data, record.slverr) != (data, slverr):
                problems.append(f"read {addr:03x}: {record.data:08x}, expected {data:08x}")
        if addr == rm.IRQ_ENABLE and request[0] == "cfg" and int(request[2], 16) == rm.IRQ_DROP:
            model.rx_frame(1, stim.frame(1, 0).data, 1 << 2, error=True)
        if model.irq() != irq_expected[-1]:
            irq_expected.append(model.irq())

    # The level after every change, starting low after reset
    irq_seen = [False] + [bool(level) for _, level in log.irq]
    if irq_seen != irq_expected:
        problems.append(f"o_irq went {irq_seen}, expected {irq_expected}")
    problems += sim.port_rule_problems(log)
    assert not problems, "\n".join(problems)
