# PORT_CTRL written while a frame's first beat waits in the ingress hold register

import random

import frames
import kf_regmap as rm
from test_targets import CTRL, figure

PORT = 3
EGRESS = 4
ROUNDS = 1000
# Rounds of port 3 per burst of the other ports, and frames per port in a burst
SEGMENT_ROUNDS = 20
BURST = 24
# Rounds in which the write must land while the first beat is held, for each value before
# the write, or the run did not make the case it is about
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
    """All ten ports send at the full AXI rate in and out, which asks the banks for more
    than two words a cycle, so word writes wait and tready falls now and then. The other
    nine ports send bursts of 24 frames to the next port up, and the egress ports drain
    after each burst, so the queues stay short and nothing is dropped. Port 3 sends frames
    to port 4 back to back, and once the first beat of each test frame is accepted,
    PORT_CTRL of port 3 is written with RX_EN flipped. The frame started on the port before
    the write landed, so the value before the write applies to it and the new one to the
    next frame, also when the first beat still waits in the hold register."""
    rng = random.Random(5)
    bench.pace_all("full")
    bench.cfg(rm.HOLDOFF, 0)
    bench.wait(400)

    def port_frame(number, tag):
        return frames.plain(rng.randint(129, 1500), PORT, number, tag=tag)

    # A frame that starts with RX_EN clear writes no words, so nothing is left to wait for
    # behind it. A kept frame therefore goes ahead of every test frame that starts with
    # RX_EN set.
    def queue(number, enabled):
        if enabled:
            bench.tx(PORT, port_frame(number, 0xA02), 1 << EGRESS)
        return bench.tx(PORT, port_frame(number, 0xA01), 1 << EGRESS)

    rounds = []
    enabled = True
    frame = None
    for number in range(ROUNDS):
        # Burst of the other ports
        if number % SEGMENT_ROUNDS == 0:
            segment = number // SEGMENT_ROUNDS
            if segment:
                bench.sync()
                bench.drain(300)
            for source in range(rm.NUM_PORTS):
                if source == PORT:
                    continue
                target = (source + 1) % rm.NUM_PORTS
                for index in range(BURST):
                    data = frames.plain(rng.randint(200, 1500), source,
                                        segment * BURST + index, tag=0xA00)
                    bench.tx(source, data, 1 << target)
            frame = queue(number, enabled)

        # Write once the first beat of the test frame is in
        if enabled:
            bench.stim.beat(PORT, 1 << 20)
        bench.stim.beat(PORT, 1)
        setting = not enabled
        bench.port_cfg(PORT, rm.PORT_CTRL, CTRL if setting else CTRL & ~rm.RX_EN)
        rounds.append((frame, len(bench.apb) - 1, enabled))
        enabled = setting

        # The next frames follow without a gap
        following = number + 1
        if following % SEGMENT_ROUNDS and following < ROUNDS:
            frame = queue(following, enabled)
        bench.stim.beat(PORT, 1 << 20)
    bench.settle()
    bench.run()

    log = bench.log
    spans = low_spans(log, PORT)
    delivered = {rx.data for rx in log.rx if rx.port == EGRESS and not rx.abort}
    held = {True: 0, False: 0}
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
            held[old] += 1
        if (frame.data in delivered) != old:
            bench.problems.append(f"frame {frame.index}: first beat at {record.first}, write at "
                                  f"{write.cycle}, RX_EN was {int(old)} before the write, "
                                  f"delivered {int(frame.data in delivered)}")
    for old, count in held.items():
        if count < HELD_MINIMUM:
            bench.problems.append(f"the write met a held first beat with RX_EN {int(old)} "
                                  f"before it in {count} rounds, fewer than {HELD_MINIMUM}")
    figure("ingress_hold_rounds_held_kept", held[True], "rounds")
    figure("ingress_hold_rounds_held_discarded", held[False], "rounds")
    figure("ingress_hold_low_spans", len(spans), "spans")
    bench.finish()
