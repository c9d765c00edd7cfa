# PORT_CTRL written while a frame's first beat waits in the ingress hold register

import random

import frames
import kf_regmap as rm
from test_targets import CTRL, figure

PORT = 3
EGRESS = 4
ROUNDS = 1000
# Rounds in which the write must land while the first beat is held, or the run did not make
# the case it is about
HELD_MINIMUM = 10


def low_spans(log, port):
    """[first, last] cycles in which o_rx_tready of the port was low after init."""
    spans = []
    start = None
    for cycle, which, ready in log.rx_ready:
        if which != port:
            continue
        if not ready and start is None:
            start = cycle
        elif ready and start is not None:
            spans.append((start, cycle - 1))
            start = None
    if start is not None:
        spans.append((start, 1 << 62))
    return spans


def held_through(spans, first, last):
    return any(low <= first and last <= high for low, high in spans)


def test_port_ctrl_write_meets_held_first_beat(bench):
    """Every port sends at full rate, more than the buffer takes, so parsers stall and tready
    falls. The other nine ports stream to one egress port each, and port 3 sends short frames
    to port 4. Once the first beat of each such frame is accepted, PORT_CTRL of port 3 is
    written with RX_EN flipped. The frame started on the port before the write
    landed, so the value before the write applies to it and the new one to the next frame,
    also when the first beat still waits in the hold register."""
    rng = random.Random(5)
    bench.pace_all("full")
    bench.cfg(rm.HOLDOFF, 0)
    bench.wait(400)
    for source in range(rm.NUM_PORTS):
        if source == PORT:
            continue
        target = (source + 1) % rm.NUM_PORTS
        for number in range(230):
            data = frames.plain(rng.randint(200, 1500), source, number, tag=0xA00)
            bench.tx(source, data, 1 << target)

    rounds = []
    enabled = True
    for number in range(ROUNDS):
        data = frames.plain(rng.randint(129, 256), PORT, number, tag=0xA01)
        frame = bench.tx(PORT, data, 1 << EGRESS)
        bench.stim.beat(PORT, 1)
        setting = not enabled
        bench.port_cfg(PORT, rm.PORT_CTRL, CTRL if setting else CTRL & ~rm.RX_EN)
        rounds.append((frame, len(bench.apb) - 1, enabled))
        enabled = setting
        bench.stim.beat(PORT, 1 << 20)
        bench.wait(rng.randint(2, 6))
    bench.settle()
    bench.run()

    log = bench.log
    spans = low_spans(log, PORT)
    delivered = {rx.data for rx in log.rx if rx.port == EGRESS and not rx.abort}
    held = 0
    for frame, mark, old in rounds:
        record = log.completed(PORT, frame.index)
        write = log.apb[mark]
        if record is None:
            bench.problems.append(f"frame {frame.index} of port {PORT} not taken")
            continue
        if not record.first < write.cycle <= record.last:
            bench.problems.append(f"frame {frame.index}: write at {write.cycle} outside its beats "
                                  f"{record.first} to {record.last}")
            continue

        # The parser takes a beat the cycle after it is accepted, and a stall then makes
        # tready low from the cycle after that. So tready low from first + 2 to the cycle
        # after the write means the first beat was still held once the new value was in.
        if write.cycle >= record.first + 2 and held_through(spans, record.first + 2,
                                                           write.cycle + 1):
            held += 1
        if (frame.data in delivered) != old:
            bench.problems.append(f"frame {frame.index}: first beat at {record.first}, write at "
                                  f"{write.cycle}, RX_EN was {int(old)} before the write, "
                                  f"delivered {int(frame.data in delivered)}")
    if held < HELD_MINIMUM:
        bench.problems.append(f"the write met a held first beat in {held} rounds, fewer than "
                              f"{HELD_MINIMUM}")
    figure("ingress_hold_rounds_held", held, "rounds")
    figure("ingress_hold_low_spans", len(spans), "spans")
    bench.finish()
