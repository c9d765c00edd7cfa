# RED_CTRL.MODE written while frames pass: each frame keeps the mode of its first beat

import pytest

import frames
import kf_regmap as rm
from test_targets import figure

MODES = {"off": rm.MODE_OFF, "prp": rm.MODE_PRP, "hsr": rm.MODE_HSR}
CHANGES = [(old, new) for old in MODES for new in MODES if old != new]

# Edge sources: untagged, HSR-tagged and PRP-tagged frames to an edge port and both
# interlinks, and one untagged frame to interlink A only
UNTAGGED, HSR_EDGE, PRP_EDGE, ONLY_A = 1, 2, 5, 6
RING_A, RING_B = 8, 9
EDGE_OUT, LEAD_OUT = 4, 3
PROBE_PORTS = (UNTAGGED, HSR_EDGE, PRP_EDGE, ONLY_A, RING_A)
EDGE_DEST = 1 << EDGE_OUT | 1 << RING_A | 1 << RING_B
LEAD_SIZE = 64
PROBE_SIZE = 100
COPY_SIZE = 80
LEAD_BEATS = LEAD_SIZE // 4
# The write lands from this many cycles before the first beat of the probes to this many
# after the last beat of the later ring frame, past the cycle it can be enqueued
BEFORE = 4
AFTER = 40
# Cycles from the write until interlink B's MAC starts again
SETTLE = 120

COUNTERS = [(port, name) for port in (RING_A, RING_B)
            for name in ("DROP_DUP", "TX_FRAMES", "TX_BYTES", "TX_DROP")]
COUNTERS += [(port, "TX_FRAMES") for port in (LEAD_OUT, EDGE_OUT)]
COUNTERS += [(port, "DROP_ADMIT") for port in (UNTAGGED, HSR_EDGE, PRP_EDGE, ONLY_A)]


def round_frames(number):
    """Frames of one round: copies of an HSR pair and a PRP pair, the edge frames, and
    leads that put the probes' first beats in one cycle."""
    tag = 0xD00
    hsr_copy = frames.with_hsr(frames.plain(COPY_SIZE - 6, 0x20, number, tag=tag,
                                            da=frames.mac(0xE0, number), vlan=(1, 10)),
                               0x1000 + number, 0)
    prp_body = frames.plain(COPY_SIZE - 6, 0x21, number, tag=tag, da=frames.mac(0xE1, number))
    return {
        "hsr_copy": hsr_copy,
        "prp_a": frames.with_prp(prp_body, 0x2000 + number, 0xA),
        "prp_b": frames.with_prp(prp_body, 0x2000 + number, 0xB),
        UNTAGGED: frames.plain(PROBE_SIZE, UNTAGGED, number, tag=tag),
        HSR_EDGE: frames.with_hsr(frames.plain(PROBE_SIZE - 6, HSR_EDGE, number, tag=tag),
                                  0x3000 + number, 0),
        PRP_EDGE: frames.with_prp(frames.plain(PROBE_SIZE - 6, PRP_EDGE, number, tag=tag),
                                  0x4000 + number, 0xA),
        ONLY_A: frames.plain(PROBE_SIZE, ONLY_A, number, tag=tag),
        "leads": {port: frames.plain(LEAD_SIZE, port, 0x800 + number, tag=tag + 1)
                  for port in PROBE_PORTS},
    }


def first_copies(bench, parts):
    """Copies from interlink B that the ring frames of the round will meet in the table."""
    bench.tx(RING_B, parts["hsr_copy"], 1 << LEAD_OUT | 1 << RING_A)
    bench.tx(RING_B, parts["prp_b"], 1 << LEAD_OUT)


def read_round_counters(bench):
    for port, name in COUNTERS:
        bench.rd(rm.stat_reg(port, name))
    bench.rd(rm.DUP_DISCARD)
    bench.rd(rm.OWN_REMOVED)
    bench.rd(rm.NODE_SEQ)


def waits(span):
    return range(LEAD_BEATS - BEFORE - 6, LEAD_BEATS + span + AFTER)


def change_id(change):
    return f"{change[0]}_to_{change[1]}"


@pytest.mark.parametrize("holdoff", ["clear", "held"])
@pytest.mark.parametrize("change", CHANGES, ids=change_id)
def test_mode_write_meets_frame(bench, change, holdoff):
    """In every round the mode is the old one, and copies of an HSR and a PRP frame come in
    from interlink B. Then edge ports send an untagged, an HSR-tagged and a PRP-tagged frame
    to an edge port and both interlinks, and an untagged frame to interlink A alone, while
    interlink A sends the second copies. RED_CTRL.MODE is written once, landing in a
    different cycle of that passage in each round. Interlink B's MAC is stopped, so the
    frames for it leave after the write. The frame returned from the HSR-tagged edge frame
    then comes in from interlink B in the new mode, the mode goes back, and third copies
    and the returned frame come in again. With the hold-off kept, edge frames in PRP or HSR
    mode never reach the interlinks. Every frame, sequence number and counter is checked
    against the mode of its first beat."""
    old, new = MODES[change[0]], MODES[change[1]]
    for port in PROBE_PORTS + (RING_B,):
        bench.pace(port, "full")
    if holdoff == "clear":
        bench.cfg(rm.HOLDOFF, 0)
    bench.port_cfg(RING_A, rm.PORT_CTRL, rm.RX_EN | rm.TX_EN | rm.TRUST | rm.VLAN_TAG << rm.VLAN_SHIFT)
    bench.port_cfg(RING_B, rm.PORT_CTRL, rm.RX_EN | rm.TX_EN | rm.TRUST | rm.VLAN_STRIP << rm.VLAN_SHIFT)
    bench.cfg(rm.RED_CTRL, old)
    bench.wait(400)

    span = (PROBE_SIZE + 3) // 4 + COPY_SIZE // 4
    rounds = []
    parts = round_frames(0)
    first_copies(bench, parts)
    bench.sync()
    bench.drain(100)
    for number, wait in enumerate(waits(span)):
        following = round_frames(number + 1)

        # Probes, with the write landing somewhere in their passage
        bench.stim.ready(RING_B, "off")
        indices = {}
        for port, lead in parts["leads"].items():
            bench.tx(port, lead, 1 << LEAD_OUT)
            indices[port] = len(bench.stim.frames[port])
        bench.tx(UNTAGGED, parts[UNTAGGED], EDGE_DEST)
        bench.tx(HSR_EDGE, parts[HSR_EDGE], EDGE_DEST)
        bench.tx(PRP_EDGE, parts[PRP_EDGE], EDGE_DEST)
        bench.tx(ONLY_A, parts[ONLY_A], 1 << RING_A)
        bench.tx(RING_A, parts["hsr_copy"], 1 << LEAD_OUT | 1 << RING_B)
        bench.tx(RING_A, parts["prp_a"], 1 << LEAD_OUT)
        bench.stim.beat(RING_A, 1)
        bench.wait(wait)
        bench.cfg(rm.RED_CTRL, new)
        write = len(bench.apb) - 1
        bench.wait(SETTLE)
        bench.stim.ready(RING_B, "on")
        bench.sync()
        bench.drain(100)

        # The HSR-tagged edge frame back from the ring, in the new mode
        bench.tx(RING_B, parts[HSR_EDGE], 1 << LEAD_OUT | 1 << RING_A)
        bench.sync()
        bench.drain(100)

        # Old mode again: third copies, the frame back once more, next round's first copies
        bench.cfg(rm.RED_CTRL, old)
        bench.tx(RING_A, parts[HSR_EDGE], 1 << LEAD_OUT | 1 << RING_B)
        bench.tx(RING_B, parts["hsr_copy"], 1 << LEAD_OUT | 1 << RING_A)
        bench.tx(RING_B, parts["prp_b"], 1 << LEAD_OUT)
        first_copies(bench, following)
        bench.sync()
        bench.drain(100)
        read_round_counters(bench)
        rounds.append((number, write, indices))
        parts = following
    bench.settle()
    bench.run()

    # The sweep must reach from before the first probe beat to past the later ring frame
    log = bench.log
    offsets = set()
    reach = None
    for number, write, indices in rounds:
        records = {port: log.completed(port, index) for port, index in indices.items()}
        later = log.completed(RING_A, indices[RING_A] + 1)
        if None in records.values() or later is None:
            bench.problems.append(f"round {number}: a probe was not taken")
            continue
        starts = {record.first for record in records.values()}
        if len(starts) != 1:
            bench.problems.append(f"round {number}: probes started in cycles {sorted(starts)}")
            continue
        start = starts.pop()
        offset = log.apb[write].cycle - start
        offsets.add(offset)
        reach = max(reach or 0, later.last - start + AFTER)
    wanted = set(range(-BEFORE, (reach or 0) + 1))
    if reach is None or not wanted <= offsets:
        bench.problems.append(f"write never landed at offsets {sorted(wanted - offsets)}")
    figure(f"mode_{change_id(change)}_{holdoff}_offsets",
           f"{min(offsets, default=None)}..{max(offsets, default=None)}", "cycles")
    figure(f"mode_{change_id(change)}_{holdoff}_rounds", len(rounds), "rounds")

    # Frames of both modes seen, so the sweep crossed the rule in every round kind
    modes = {bench.frame_mode[(RING_A, index)] for _, _, indices in rounds
             for index in (indices[RING_A], indices[RING_A] + 1)}
    if modes != {old, new}:
        bench.problems.append(f"ring frames saw modes {sorted(modes)} only")
    bench.finish()
