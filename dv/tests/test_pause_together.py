# Several pause commands in one cycle

from collections import Counter

import frames

SOURCES = (0, 1)
EGRESS = (2, 4, 6)
# With the reset class and PFC maps, class c rides wire priority c
CLASSES = (0, 3, 5, 6)
PER_CLASS = 3
DELAY = 5

# Commands of each step in stimulus order, given in one cycle, now or DELAY cycles later.
# Port 6 comes twice in the first two steps, and its second command must win.
STEPS = [
    (0, [(6, 0x01), (6, 0x28), (2, 0x60), (4, 0x09)]),
    (DELAY, [(2, 0x00), (6, 0x20), (6, 0x08), (4, 0x01)]),
    (0, [(4, 0x00), (6, 0x00)]),
]


def masks_after_each_step():
    state = {port: 0 for port in EGRESS}
    found = []
    for _, commands in STEPS:
        state.update(commands)
        found.append(dict(state))
    return found


def test_pause_commands_in_one_cycle(bench):
    """Every step gives several pause commands in one cycle to different egress ports, and
    one port twice. Multicast frames of classes on paused and free priorities wait on all
    three ports. After each step we check that a frame leaves a port in the first step that
    frees its priority there, that the model sends the same frames, and that each port's
    pause state changed once, in the cycle the step names, to its last command's mask."""
    dest = sum(1 << port for port in EGRESS)
    masks = masks_after_each_step()
    sent_before = []
    marks = []
    sent = []

    for number, (delay, commands) in enumerate(STEPS):
        sent_before.append({})
        bench.action(lambda model, seen=sent_before[-1]: seen.update(
            {port: len(model.sent[port]) for port in EGRESS}))
        if delay:
            marks.append(bench.pause_later(commands, delay))
        else:
            marks.append(bench.pause_together(commands))
        if number == 0:
            for source in SOURCES:
                for index in range(PER_CLASS * len(CLASSES)):
                    cls = CLASSES[index % len(CLASSES)]
                    data = frames.plain(64 + 50 * index, source, index, tag=0xC10,
                                        vlan=(cls, 10))
                    bench.tx(source, data, dest)
                    sent.append((data, cls))
        bench.sync()
        bench.drain(600)
    sent_before.append({})
    bench.action(lambda model, seen=sent_before[-1]: seen.update(
        {port: len(model.sent[port]) for port in EGRESS}))
    bench.settle()
    bench.run()

    log = bench.log
    problems = []
    lands = [bench.cycle_of(mark) + 1 + delay for mark, (delay, _) in zip(marks, STEPS)]
    bounds = lands + [log.done + 1]

    # Pause state as driven to the block
    starts = [bench.cycle_of(mark) for mark in marks] + [log.done + 1]
    for number, (low, high) in enumerate(zip(starts, starts[1:])):
        changes = sorted((cycle, port, mask) for cycle, port, mask in log.pause_state
                         if low < cycle <= high)
        before = masks[number - 1] if number else {port: 0 for port in EGRESS}
        want = sorted((lands[number], port, masks[number][port]) for port in EGRESS
                      if masks[number][port] != before[port])
        if changes != want:
            problems.append(f"step {number}: pause state changes {changes}, expected {want}")

    # Each frame leaves in the first step that frees its priority on the port
    for port in EGRESS:
        out = {rx.data: rx.first for rx in log.rx if rx.port == port and not rx.abort}
        for data, cls in sent:
            step = next(number for number, state in enumerate(masks)
                        if not state[port] >> cls & 1)
            first = out.get(data)
            if first is None:
                problems.append(f"port {port}: class {cls} frame {data[:16].hex()} never left")
            elif not bounds[step] <= first < bounds[step + 1]:
                problems.append(f"port {port}: class {cls} frame left at {first}, expected in "
                                f"step {step} from {bounds[step]} to {bounds[step + 1]}")

    # Frames of each step against the model
    for number, (low, high) in enumerate(zip(bounds, bounds[1:])):
        for port in EGRESS:
            model = [record.data for record in
                     bench.model.sent[port][sent_before[number][port]:
                                            sent_before[number + 1][port]]]
            seen = [rx.data for rx in log.rx
                    if rx.port == port and not rx.abort and low <= rx.first < high]
            if Counter(model) != Counter(seen):
                problems.append(f"step {number}: port {port} sent {len(seen)} frames, model "
                                f"{len(model)}")

    bench.problems.extend(problems)
    bench.finish()
