# Own frames posted in bursts and removed when they come back round the ring

import struct

import pytest
from scapy.all import Raw

import frames
import kf_regmap as rm
from conftest import Bench
from kf_model import TmModel
from test_targets import figure

INTERLINK_A = 8
INTERLINK_B = 9
INTERLINKS = (INTERLINK_A, INTERLINK_B)
EDGE_PORTS = range(rm.NUM_EDGE)
TO_RING = 1 << INTERLINK_A | 1 << INTERLINK_B
EDGE_MASK = (1 << rm.NUM_EDGE) - 1
# A frame from an interlink goes to every edge port and on round the ring
RING_DEST = {INTERLINK_A: EDGE_MASK | 1 << INTERLINK_B, INTERLINK_B: EDGE_MASK | 1 << INTERLINK_A}
OTHER = {INTERLINK_A: INTERLINK_B, INTERLINK_B: INTERLINK_A}

ROUNDS = 12
EDGE_SIZE = 60
# Peer frames of several lengths, so their last beats fall in and out of step with the
# edge frames
PEER_SIZES = (60, 60, 68, 64)
OWN_TAG = 0x0E1
PEER_TAG = 0x0E2

# Every edge frame carries the node's SA. The keys posted are then exactly (SA, 0..N-1)
# whatever order the pipeline numbers frames that end in one cycle, so the copies we
# return match them without knowing that order.
NODE_SA = "02:4b:46:0e:00:01"
RING_DA = "02:4b:46:0e:ff:01"
PEER_SA = {INTERLINK_A: "02:4b:46:0e:0a:01", INTERLINK_B: "02:4b:46:0e:0b:01"}
PEER_DA = "02:4b:46:0e:fe:01"
PEER_SEQ_BASE = {INTERLINK_A: 0x4000, INTERLINK_B: 0x8000}


class OwnBench(Bench):
    """Bench that keeps the model's outcome of every frame."""

    def __init__(self, name, seed=1):
        super().__init__(name, seed)
        self.outcome_of = {}

    def _apply_frame(self, frame):
        before = len(self.model.outcomes)
        super()._apply_frame(frame)
        if len(self.model.outcomes) > before:
            self.outcome_of[(frame.port, frame.index)] = self.model.outcomes[-1]


@pytest.fixture
def own_bench(request):
    name = request.node.name.replace("[", "_").replace("]", "")
    return OwnBench(name)


def edge_frame(port, number):
    header = frames.head(RING_DA, NODE_SA, None, frames.ETYPE_TEST)
    body = header / Raw(frames.marker(OWN_TAG, port, number))
    return frames.fit(body, EDGE_SIZE, OWN_TAG * 7919 + port * 1009 + number)


def peer_frame(port, number):
    """A frame another node puts on the ring, as it arrives on one interlink."""
    size = PEER_SIZES[number % len(PEER_SIZES)]
    header = frames.head(PEER_DA, PEER_SA[port], None, frames.ETYPE_TEST)
    body = header / Raw(frames.marker(PEER_TAG, port, number))
    inner = frames.fit(body, size - 6, PEER_TAG * 7919 + port * 1009 + number)
    return frames.with_hsr(inner, PEER_SEQ_BASE[port] + number, 0xA if port == INTERLINK_A else 0xB)


def burst(rounds):
    edge = [{port: edge_frame(port, number) for port in EDGE_PORTS} for number in range(rounds)]
    peers = {port: [peer_frame(port, number) for number in range(rounds)] for port in INTERLINKS}
    return edge, peers


def ring_output(edge, peers):
    """Frames the model sends on each interlink for the burst. Each one is sent back in on
    the other interlink as the ring returns it, its HSR tag unchanged."""
    model = TmModel()
    model.apb_write(rm.RED_CTRL, rm.MODE_HSR)
    model.apb_write(rm.HOLDOFF, 0)
    for number, sources in enumerate(edge):
        for port, data in sources.items():
            model.rx_frame(port, data, TO_RING)
        for port in INTERLINKS:
            model.rx_frame(port, peers[port][number], RING_DEST[port])
    return {port: [sent.data for sent in model.sent[port]] for port in INTERLINKS}


def marked(data, tag):
    """(ingress port, number) of a frame carrying the marker of tag, else None."""
    position = data.find(struct.pack(">HB", tag, 0x5A))
    if position < 0:
        return None
    port, number = struct.unpack(">BI", data[position + 3:position + 8])
    return port, number


def check_same_cycle(bench, sent, pace):
    """Stimulus check: the eight edge frames of each round end in one cycle. At full stream
    rate the block may hold ingress back, so only the first round must, and the count of
    rounds that did is printed."""
    last = {(record.port, record.index): record.last for record in bench.log.txq}
    together = []
    for number, round_frames in enumerate(sent):
        ends = {last.get((frame.port, frame.index)) for frame in round_frames}
        if len(ends) == 1 and None not in ends:
            together.append(number)
    figure(f"own_post_burst_{pace}_rounds_in_one_cycle", len(together), "rounds")
    required = range(len(sent)) if pace == "line" else range(1)
    apart = [number for number in required if number not in together]
    if apart:
        bench.problems.append(f"edge frames of rounds {apart[:8]} did not end in one cycle")


def check_own_removed(bench, edge, returning):
    """Every edge frame leaves once on each interlink and its returning copies go nowhere."""
    problems = []
    count = len(edge) * rm.NUM_EDGE
    outcomes = [bench.outcome_of.get((frame.port, frame.index)) for frame in returning]
    if outcomes.count("own") != 2 * count:
        problems.append(f"model removes {outcomes.count('own')} of {len(returning)} returning "
                        f"copies, the stimulus intends all {2 * count}")

    seen = {port: [] for port in range(rm.NUM_PORTS)}
    for record in bench.log.rx:
        if not record.abort and marked(record.data, OWN_TAG) is not None:
            seen[record.port].append(marked(record.data, OWN_TAG))
    want = sorted((port, number) for number in range(len(edge)) for port in EDGE_PORTS)
    for port in INTERLINKS:
        if sorted(seen[port]) != want:
            problems.append(f"interlink {port} sent {len(seen[port])} edge frames, "
                            f"{len(set(seen[port]))} distinct, expected each of {count} once")
    for port in EDGE_PORTS:
        if seen[port]:
            problems.append(f"edge port {port} was sent {len(seen[port])} returning own frames")
    bench.problems.extend(problems)


def returned_within_forget(bench, posted, returned):
    """Stimulus check: every copy came back before the forget time could run out."""
    last = {(record.port, record.index): record.last for record in bench.log.txq}
    first_post = min(last[(frame.port, frame.index)] for frame in posted)
    final_return = max(last[(frame.port, frame.index)] for frame in returned)
    forget = bench.model.values[rm.DDT_FORGET] * bench.model.values[rm.DDT_TICK]
    if final_return - first_post >= forget:
        bench.problems.append(f"copies returned {final_return - first_post} cycles after the "
                              f"first post, forget time {forget} cycles")


@pytest.mark.parametrize("pace", ["full", "line"])
def test_own_post_burst(own_bench, pace):
    """In HSR mode with the hold-off cleared, all eight edge ports send untagged frames to
    both interlinks, ending in one cycle, for several rounds back to back. Meanwhile both
    interlinks bring in frames of other nodes, which take table lookups. Every frame that
    leaves on an interlink then comes back on the other one, as the ring returns it. The
    returning copies of the edge frames must all be removed as own frames, and the frames of
    other nodes go where the model sends them."""
    bench = own_bench
    edge, peers = burst(ROUNDS)
    ring = ring_output(edge, peers)

    bench.cfg(rm.RED_CTRL, rm.MODE_HSR)
    bench.cfg(rm.HOLDOFF, 0)
    bench.pace_all(pace)
    bench.wait(400)

    # Burst of posts while the interlinks take lookups
    sent = [[bench.tx(port, sources[port], TO_RING) for port in EDGE_PORTS] for sources in edge]
    for port in INTERLINKS:
        for data in peers[port]:
            bench.tx(port, data, RING_DEST[port])
    bench.sync()
    bench.drain(300)
    bench.rd(rm.NODE_SEQ)
    bench.rd(rm.OWN_REMOVED)

    # Everything comes back round the ring
    returning = []
    for port in INTERLINKS:
        for data in ring[port]:
            frame = bench.tx(OTHER[port], data, RING_DEST[OTHER[port]])
            if marked(data, OWN_TAG) is not None:
                returning.append(frame)
    bench.settle()
    bench.run()

    taken = {(record.port, record.index) for record in bench.log.txq}
    missing = [frame for frame in returning if (frame.port, frame.index) not in taken]
    if missing:
        bench.problems.append(f"{len(missing)} returning copies never taken")
    check_same_cycle(bench, sent, pace)
    if pace == "line":
        bench.check_no_stall()
    check_own_removed(bench, edge, returning)
    if not missing:
        posted = [frame for round_frames in sent for frame in round_frames]
        returned_within_forget(bench, posted, returning)
    bench.finish()
