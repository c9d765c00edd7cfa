# Corner cases of the buffer pools, multicast release, flush and reset

import frames
import kf_regmap as rm
import kftm_sim as sim
from test_targets import CTRL, NEVER, cells, figure, pause_changes, sent_frames
from test_review import check_pause_history, pause_req, pausing, read_value

SV_SIZE = 200


def sv_like(size, port, index, tag):
    return frames.plain(size, port, index, tag=tag, da=frames.SV_DA, ethertype=frames.ETYPE_SV)


def test_shared_at_limit_lossless(bench):
    # Ring port 9 fills the 20-cell shared pool exactly with class 5 frames held on port 5
    # (no guaranteed cells for class 5). Then a 2-cell GOOSE from edge port 1 must go to
    # headroom and pause, and one from ring port 8 must take the class 6 guaranteed pool.
    shared = 20
    bench.cfg(rm.SHARED_SIZE, shared)
    bench.cfg(rm.GUAR_SIZE + 4 * 5, 0)
    pausing(bench, 1)
    bench.wait(400)
    bench.pause(5, 0x20)
    bench.pause(6, 0x40)
    for number in range(shared // cells(SV_SIZE)):
        bench.tx(9, sv_like(SV_SIZE, 9, number, 0x700), 1 << 5)
    bench.sync()
    bench.wait(200)
    bench.rd(rm.STATUS)

    edge = frames.goose(SV_SIZE, 1, 0)
    bench.tx(1, edge, 1 << 6)
    bench.sync()
    bench.wait(200)
    held = pause_req(bench, 1)
    bench.rd(rm.STATUS)
    ring = frames.goose(SV_SIZE, 8, 0)
    bench.tx(8, ring, 1 << 7)
    bench.sync()
    bench.drain(300)
    ring_pause = pause_req(bench, 8)
    bench.read_counters((1, 5, 6, 7, 8, 9))
    go = bench.pause(6, 0x00)
    bench.sync()
    bench.drain(300)
    after = pause_req(bench, 1)
    bench.pause(5, 0x00)
    bench.settle()
    bench.run()

    log = bench.log
    changes = pause_changes(log, 1)
    if read_value(bench, held) != 0x40 or read_value(bench, after) != 0:
        bench.problems.append(f"PAUSE_REQ[1] {read_value(bench, held):02x} with the edge frame "
                              f"in headroom, {read_value(bench, after):02x} after")
    if read_value(bench, ring_pause) != 0 or pause_changes(log, 8):
        bench.problems.append("ring port 8 requested pause")
    out = {rx.data: rx for rx in sent_frames(log, 6)}
    if [mask for _, mask in changes] == [0x40, 0x00] and edge in out:
        (on, _), (off, _) = changes
        arrival = log.completed(1, 0)
        if not arrival.first <= on <= arrival.last + 40:
            bench.problems.append(f"pause at {on}, edge frame in {arrival.first} to {arrival.last}")
        if off < out[edge].first or off < bench.cycle_of(go):
            bench.problems.append(f"pause released at {off} before the edge frame left")
        figure("corner_edge_pause_held", off - on, "cycles")
    else:
        bench.problems.append(f"pause changes on port 1: {changes}")
    if [rx.data for rx in sent_frames(log, 7)] != [ring]:
        bench.problems.append("the ring GOOSE was not delivered to port 7")
    check_pause_history(bench, 1)
    status = [record.data for record in log.reads() if record.addr == rm.STATUS]
    figure("corner_free_cells_shared_full", status[0] >> 16 & 0xFFF, "cells")
    bench.finish()


def test_multicast_one_destination_paused(bench):
    # Port 4 is paused on every priority. The other eight copies drain, the cells stay
    # until port 4 reads its copy, and are counted once in FREE_CELLS.
    bench.wait(400)
    bench.pause(4, 0xFF)
    sent = []
    for number, size in enumerate((60, 129, 300, 700, 1000, 1524, 64, 256)):
        if number % 2:
            data = frames.goose(max(size, 100), 0, number)
        else:
            data = frames.plain(size, 0, number, tag=0x710, vlan=(number % 8, 20))
        sent.append(data)
        bench.tx(0, data, 0x3FE)
    bench.sync()
    bench.drain(500)
    bench.rd(rm.STATUS)
    bench.read_counters((0, 4))
    go = bench.pause(4, 0x00)
    bench.settle()
    bench.run()

    log = bench.log
    stored = sum(cells(len(data)) for data in sent)
    status = [record.data >> 16 & 0xFFF for record in log.reads() if record.addr == rm.STATUS]
    if status[0] != rm.NUM_CELLS - stored or status[-1] != rm.NUM_CELLS:
        bench.problems.append(f"FREE_CELLS {status[0]} while held ({stored} cells stored), "
                              f"{status[-1]} at the end")
    for port in range(1, rm.NUM_PORTS):
        early = sent_frames(log, port, before=bench.cycle_of(go))
        want = 0 if port == 4 else len(sent)
        if len(early) != want:
            bench.problems.append(f"port {port} sent {len(early)} frames before the unpause")
        if len(sent_frames(log, port)) != len(sent):
            bench.problems.append(f"port {port} sent {len(sent_frames(log, port))} frames")
    figure("corner_multicast_free_cells_held", status[0], "cells")
    figure("corner_multicast_free_cells_end", status[-1], "cells")
    bench.finish()


def test_flush_disabled_port(bench):
    port = 2
    bench.wait(400)
    bench.pause(port, 0xFF)
    for number in range(6):
        bench.tx(0, frames.plain(100 + 250 * number, 0, number, tag=0x720), 1 << port | 1 << 6)
    for number in range(4):
        bench.tx(1, frames.goose(150 + 300 * number, 1, number), 1 << port)
    bench.sync()
    bench.drain(500)
    bench.rd(rm.STATUS)
    bench.port_cfg(port, rm.PORT_CTRL, CTRL & ~rm.TX_EN)
    flush = bench.pause(port, 0x00)
    bench.sync()
    bench.drain(500)
    bench.read_counters((0, 1, port, 6))
    enable = bench.action(lambda model: None)
    bench.port_cfg(port, rm.PORT_CTRL, CTRL)
    later = [frames.plain(90 + number, 3, number, tag=0x721) for number in range(3)]
    for data in later:
        bench.tx(3, data, 1 << port)
    bench.settle()
    bench.run()

    log = bench.log
    out = sent_frames(log, port)
    if any(rx.first < bench.cycle_of(enable) for rx in out):
        bench.problems.append(f"port {port} sent frames while disabled")
    if [rx.data for rx in out] != later:
        bench.problems.append(f"port {port} sent {len(out)} frames after re-enable")
    status = [record.data >> 16 & 0xFFF for record in log.reads() if record.addr == rm.STATUS]
    flushed = [record.data for record in log.reads()
               if record.addr == rm.stat_reg(port, "TX_FLUSH")]
    if flushed[0] != 10 or status[1] != rm.NUM_CELLS:
        bench.problems.append(f"TX_FLUSH {flushed[0]}, FREE_CELLS {status[1]} after the flush")
    figure("corner_flush_count", flushed[0], "frames")
    figure("corner_flush_free_cells", status[1], "cells")
    bench.finish()


def test_reset_under_traffic_accounting(bench):
    # Before the reset: a held queue, a pausing pair in XOFF with headroom in use and
    # multicast frames in flight. After it, the pools, queues and pairs must start from
    # zero, which the admission of a second identical load shows against a fresh model.
    bench.cfg(rm.SHARED_SIZE, 40)
    pausing(bench, 0)
    bench.wait(400)
    bench.pause(7, 0xFF)
    for number in range(20):
        bench.tx(0, frames.goose(300, 0, number), 1 << 7 | 1 << 3)
        bench.tx(1, frames.plain(400, 1, number, tag=0x730), 1 << 7)
        bench.tx(2, frames.plain(1000, 2, number, tag=0x731), 0x3FB)
    bench.wait(6000)
    bench.stim.beat(2, 150)
    bench.stim.pause(7, 0x00)
    bench.stim.reset(10)
    bench.apb.append(("act", lambda model: model.reset(), None, None))
    bench.wait(400)
    marks = [pause_req(bench, port) for port in range(rm.NUM_PORTS)]
    bench.sync()
    bench.drain(500)
    bench.read_counters()

    # The same load again on the fresh block
    bench.cfg(rm.SHARED_SIZE, 40)
    pausing(bench, 0)
    bench.pause(7, 0xFF)
    for number in range(20):
        bench.tx(0, frames.goose(300, 0, 100 + number), 1 << 7 | 1 << 3)
        bench.tx(1, frames.plain(400, 1, 100 + number, tag=0x730), 1 << 7)
    bench.sync()
    bench.wait(300)
    bench.read_counters((0, 1, 3, 7))
    bench.pause(7, 0x00)
    bench.settle()
    bench.stim.end()
    log = sim.run(bench.stim, bench.name, seed=bench.seed)
    bench.log = log

    reset = log.resets[1]
    cut = bench.replay_after_reset(reset)

    problems = list(bench.problems) + sim.check_aborts(log)
    problems += sim.compare_egress(bench.model, log, (reset.last, NEVER))
    for port, mark in enumerate(marks):
        if read_value(bench, mark) != 0:
            problems.append(f"PAUSE_REQ[{port}] {read_value(bench, mark):02x} after reset")
    after = [(cycle, mask) for cycle, mask in pause_changes(log, 0) if cycle > reset.last]
    if [mask for _, mask in after] != bench.model.pause_history[0]:
        problems.append(f"port 0 pause changes after reset {after}, model "
                        f"{bench.model.pause_history[0]}")
    before = [mask for cycle, mask in pause_changes(log, 0) if cycle < reset.first]
    if not before or before[-1] != 0x40:
        problems.append(f"port 0 was not in XOFF when the reset came: {before}")
    status = [record.data for record in log.reads()
              if record.addr == rm.STATUS and record.cycle > reset.last]
    figure("corner_reset_free_cells_after", status[0] >> 16 & 0xFFF, "cells")
    figure("corner_reset_frames_cut", len(cut), "frames")
    assert not problems, "\n".join(problems[:40])


def test_shared_pool_returns_after_drain(bench):
    # Ring port 8 sends GOOSE bursts to port 1 while port 1 is paused, so they sit in the
    # class 6 guaranteed pool (4 cells) and the 40-cell shared pool until one frame runs out
    # of pool. After the queue drains the same burst must fare exactly as the first, which
    # needs every shared cell back.
    bench.cfg(rm.SHARED_SIZE, 40)
    bench.cfg(rm.GUAR_SIZE + 4 * 6, 4)
    for burst in range(2):
        bench.pause(1, 0x40)
        for number in range(4):
            bench.tx(8, frames.goose(1_500, 8, 10 * burst + number), 1 << 1)
        bench.sync()
        bench.wait(300)
        bench.rd(rm.STATUS)
        bench.pause(1, 0x00)
        bench.sync()
        bench.drain(500)
        bench.rd(rm.STATUS)
    bench.settle()
    bench.run()
    bench.finish()
    sent = bench.model.expected()[1]
    assert len(sent) == 6, f"{len(sent)} GOOSE frames expected on port 1, the model gives 6"
