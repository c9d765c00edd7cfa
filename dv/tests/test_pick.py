# When a busy egress port picks its next frame: lossless latency, class order, pause,
# port disable and reset against the pick

import pytest

import frames
import kf_regmap as rm
import kftm_sim as sim
from conftest import PACINGS, Miss
from test_reset import check_first_access
from test_targets import (CTRL, LATENCY_LIMIT, MAX_EGRESS_BYTES, figure, goose_like,
                          line_cycles, sent_frames)
from kf_model import TmModel

PORT = 1
BULK = 0
LOSSLESS_SOURCE = 2
SIZE = 1524
BEAT_BYTES = 4
# Egress MAC pace: tready always high, or one beat per line time at 1 Gb/s
PACES = {"full": "on", "line": "line"}
BEAT_CYCLES = {"full": 1.0, "line": BEAT_BYTES * 16 / 25}
# The line MAC keeps time in 1/25 cycle, and a byte takes 16 of them
SUBCYCLES = 25
BYTE_SUBCYCLES = 16
# Cycles from A's first beat out to its last
A_SPAN = {"full": SIZE // BEAT_BYTES - 1, "line": line_cycles(SIZE - 24) - 2}


def busy_limit(pace):
    """40 cycles plus one maximum-size egress frame at the MAC's pace."""
    beats = -(-MAX_EGRESS_BYTES // BEAT_BYTES)
    if pace == "full":
        return LATENCY_LIMIT + beats
    return LATENCY_LIMIT + line_cycles(MAX_EGRESS_BYTES)


def beat_cycles(record, pace):
    """Cycles in which the MAC took each beat of an egress frame that it started after a
    stop, when the port kept tvalid high throughout: every cycle at full pace, or one beat
    per line time with the fraction kept."""
    beats = -(-len(record.data) // BEAT_BYTES)
    if pace == "full":
        return [record.first + beat for beat in range(beats)]
    step = BEAT_BYTES * BYTE_SUBCYCLES
    return [record.first + -(-step * beat // SUBCYCLES) for beat in range(beats)]


def window_opens(cycles, size):
    """The cycle after the transfer that leaves at most the pick window of a frame's bytes,
    given the cycle of each of its beats."""
    left = size
    for cycle in cycles:
        left -= min(BEAT_BYTES, left)
        if left <= rm.PICK_WINDOW_BYTES:
            return cycle + 1
    return None


def earliest_pick(record, pace):
    """The first cycle in which the port may take the frame after this one. None when the
    frame did not leave at the MAC's pace."""
    cycles = beat_cycles(record, pace)
    if cycles[-1] != record.last:
        return None
    return window_opens(cycles, len(record.data))


def sv_like(size, port, index, tag):
    return frames.plain(size, port, index, tag=tag, da=frames.SV_DA, ethertype=frames.ETYPE_SV)


def start_busy(bench, pace, number, tag, hold_model=True):
    """A is taken by the stopped port, B queued behind it, then the MAC starts pulling.
    With hold_model the model sends A and then holds the port until the test releases it."""
    first = frames.plain(SIZE, BULK, 2 * number, tag=tag)
    second = frames.plain(SIZE, BULK, 2 * number + 1, tag=tag)
    bench.stim.ready(PORT, "off")
    bench.tx(BULK, first, 1 << PORT)
    bench.sync()
    bench.wait(50)
    if hold_model:
        bench.action(lambda model: model.hold(PORT, True))
    bench.tx(BULK, second, 1 << PORT)
    bench.sync()
    bench.wait(20)
    bench.stim.ready(PORT, PACES[pace])
    bench.stim.rxbeat(PORT, 1)
    return first, second


def release_model(bench):
    return bench.action(lambda model: model.hold(PORT, False))


def setup(bench):
    for port in (BULK, LOSSLESS_SOURCE):
        bench.pace(port, "full")
    bench.wait(400)


# Lossless latency with the arrival swept over the end of A

SWEEP_CHUNKS = 2


# Cycles from the queue command of the 64-byte GOOSE frame to its last beat in, at each
# ingress pacing
GOOSE_TAIL = {"full": 16, "mac": -(-(64 + 12) * BYTE_SUBCYCLES // SUBCYCLES)}


def sweep_delays(pace, ingress):
    """Cycles from A's first beat out to the start of the GOOSE frame, so that its last
    beat lands from 90 cycles before A's end to a few cycles after it."""
    end = A_SPAN[pace] - GOOSE_TAIL[ingress]
    return range(end - 90, end + 6)


@pytest.mark.parametrize("ingress", ["full", "mac"])
@pytest.mark.parametrize("chunk", range(SWEEP_CHUNKS))
@pytest.mark.parametrize("pace", PACES)
def test_lossless_behind_one_frame(bench, pace, chunk, ingress):
    """Port 1 sends best-effort A with B queued. A GOOSE frame for port 1 ends at a point
    swept over the end of A. It must leave within 40 cycles plus one maximum-size frame at
    the MAC's pace, and once it was in 40 cycles before the port could pick after A, it must
    leave ahead of B. ingress paces the GOOSE frame's MAC."""
    setup(bench)
    bench.pace(LOSSLESS_SOURCE, PACINGS[ingress][0])
    rounds = []
    for number, delay in enumerate(sweep_delays(pace, ingress)[chunk::SWEEP_CHUNKS]):
        first, second = start_busy(bench, pace, number, 0xB00 + chunk, hold_model=False)
        bench.wait(delay)
        index = len(bench.stim.frames[LOSSLESS_SOURCE])
        goose = goose_like(64, LOSSLESS_SOURCE, number, 0xB10 + chunk)
        bench.tx(LOSSLESS_SOURCE, goose, 1 << PORT)
        rounds.append((delay, number, first, second, index, goose))
        bench.sync()
        bench.drain(100)
    bench.settle()
    bench.run()
    bench.check_pacing(ingress, ports=(LOSSLESS_SOURCE,))

    log = bench.log
    limit = busy_limit(pace)
    departure = {rx.data: rx for rx in sent_frames(log, PORT)}
    worst = (-1, None)
    ordered = 0
    for delay, number, first, second, index, goose in rounds:
        arrival = log.completed(LOSSLESS_SOURCE, index)
        queued = log.completed(BULK, 2 * number + 1)
        if arrival is None or any(data not in departure for data in (first, second, goose)):
            bench.problems.append(f"delay {delay}: a frame was not delivered")
            continue
        a_out, b_out, g_out = departure[first], departure[second], departure[goose]
        if not a_out.first <= arrival.last or queued.last >= arrival.last:
            bench.problems.append(f"delay {delay}: A not started or B not queued when the "
                                  f"GOOSE was in")
        latency = g_out.first - arrival.last
        if latency > worst[0]:
            worst = (latency, arrival.last - a_out.last)
        if latency > limit:
            bench.problems.append(Miss("latency", f"delay {delay}: GOOSE in at {arrival.last}, "
                                       f"A out {a_out.first} to {a_out.last}, B out "
                                       f"{b_out.first}, GOOSE out {g_out.first}: {latency} "
                                       f"cycles, limit {limit}"))
        earliest = earliest_pick(a_out, pace)
        if earliest is None:
            bench.problems.append(f"delay {delay}: A did not leave at the MAC's pace")
            continue
        if arrival.last + LATENCY_LIMIT < earliest:
            ordered += 1
            if g_out.first > b_out.first:
                bench.problems.append(Miss("latency", f"delay {delay}: GOOSE in at "
                                           f"{arrival.last}, {a_out.last - arrival.last} cycles "
                                           f"before A's end, left after B"))
    if ordered < 10:
        bench.problems.append(f"only {ordered} rounds had the GOOSE in well before the pick")
    name = f"pick_{pace}{chunk}" + ("" if ingress == "full" else f"_{ingress}")
    figure(f"{name}_wait_max", worst[0], "cycles")
    figure(f"{name}_wait_max_before_a_end", worst[1], "cycles")
    figure(f"{name}_ordered_rounds", ordered, "rounds")
    figure(f"pick_{pace}_limit", limit, "cycles")
    bench.finish()


# Two lossless classes queued well before A's end

@pytest.mark.parametrize("pace", PACES)
def test_two_lossless_classes_then_b(bench, pace):
    """SV (class 5) and then GOOSE (class 6) for port 1 arrive early in A. The port must
    send GOOSE, then SV, then B."""
    setup(bench)
    rounds = []
    for number, gap in enumerate((0, 7, 30)):
        first, second = start_busy(bench, pace, number, 0xB20)
        bench.wait(10)
        sv_index = len(bench.stim.frames[LOSSLESS_SOURCE])
        bench.tx(LOSSLESS_SOURCE, sv_like(100 + 20 * number, LOSSLESS_SOURCE, number, 0xB21),
                 1 << PORT)
        bench.wait(gap)
        bench.tx(LOSSLESS_SOURCE, goose_like(80 + 20 * number, LOSSLESS_SOURCE, number, 0xB22),
                 1 << PORT)
        bench.sync()
        release_model(bench)
        rounds.append((number, first, sv_index))
        bench.drain(100)
    bench.settle()
    bench.run()

    log = bench.log
    out = {rx.data: rx for rx in sent_frames(log, PORT)}
    for number, first, sv_index in rounds:
        if first not in out:
            continue
        for index in (sv_index, sv_index + 1):
            arrival = log.completed(LOSSLESS_SOURCE, index)
            if arrival is None or arrival.last + 100 > out[first].last:
                bench.problems.append(f"round {number}: lossless frame {index} in less than "
                                      f"100 cycles before A's end")
    order = [record.cls for record in bench.model.expected_records()[PORT]]
    if order != [0, 6, 5, 0] * len(rounds):
        bench.problems.append(f"model order of classes {order}")
    bench.finish(strict_ports=(PORT,))


# Pause rising before the lossless frame can be picked

def pause_delays(pace):
    """Cycles from A's first beat out to the pause, from 60 line beats before A's end to
    just before the earliest pick."""
    window = int(rm.PICK_WINDOW_BYTES // BEAT_BYTES * BEAT_CYCLES[pace] + 0.999)
    step = 2 if pace == "full" else 5
    return range(A_SPAN[pace] - int(60 * BEAT_CYCLES[pace]), A_SPAN[pace] - window - 6, step)


@pytest.mark.parametrize("pace", PACES)
def test_pause_meets_pick(bench, pace):
    """GOOSE for port 1 is queued behind A with B. Priority 6 is paused before the port can
    pick after A. B must go on, and GOOSE must not start until the pause falls."""
    setup(bench)
    rounds = []
    for number, delay in enumerate(pause_delays(pace)):
        first, second = start_busy(bench, pace, number, 0xB30)
        goose = goose_like(64, LOSSLESS_SOURCE, number, 0xB31)
        bench.tx(LOSSLESS_SOURCE, goose, 1 << PORT)
        bench.wait(delay)
        rise = bench.pause(PORT, 1 << 6)
        release_model(bench)
        bench.wait(A_SPAN[pace] - delay + 100)
        fall = bench.pause(PORT, 0)
        bench.sync()
        bench.drain(100)
        rounds.append((delay, first, second, goose, rise, fall))
    bench.settle()
    bench.run()

    log = bench.log
    out = {rx.data: rx for rx in sent_frames(log, PORT)}
    states = [(cycle, mask) for cycle, port, mask in log.pause_state if port == PORT]
    for delay, first, second, goose, rise, fall in rounds:
        if any(data not in out for data in (first, second, goose)):
            bench.problems.append(f"delay {delay}: a frame was not delivered")
            continue
        risen = [cycle for cycle, mask in states if mask and cycle >= bench.cycle_of(rise)]
        fallen = [cycle for cycle, mask in states if not mask and cycle >= bench.cycle_of(fall)]
        if not risen or not fallen:
            bench.problems.append(f"delay {delay}: pause state not logged")
            continue
        a_out, b_out, g_out = out[first], out[second], out[goose]
        earliest = earliest_pick(a_out, pace)
        if earliest is None or risen[0] > earliest:
            bench.problems.append(f"delay {delay}: pause rose at {risen[0]}, not by the "
                                  f"first take after A ending at {a_out.last}, {earliest}")
        if fallen[0] < b_out.first:
            bench.problems.append(f"delay {delay}: pause fell at {fallen[0]} before B started")
        if g_out.first < fallen[0]:
            bench.problems.append(f"delay {delay}: GOOSE started at {g_out.first} while paused "
                                  f"from {risen[0]} to {fallen[0]}, {a_out.last - risen[0]} "
                                  f"cycles before A's end")
    bench.finish(strict_ports=(PORT,))


# TX_EN cleared while A is sent

@pytest.mark.parametrize("ingress", ["full", "mac"])
@pytest.mark.parametrize("pace", PACES)
def test_disable_meets_pick(bench, pace, ingress):
    """PORT_CTRL of port 1 clears TX_EN while A is sent with B and GOOSE queued. A finishes,
    B and GOOSE are flushed and counted in TX_FLUSH, and the port sends again once TX_EN is
    set. A GOOSE frame to the idle port after that must leave within 40 cycles. ingress
    paces the GOOSE frames' MAC."""
    setup(bench)
    bench.pace(LOSSLESS_SOURCE, PACINGS[ingress][0])
    rounds = []
    for number, share in enumerate((0.1, 0.5, 0.8)):
        first, second = start_busy(bench, pace, number, 0xB40)
        bench.tx(LOSSLESS_SOURCE, goose_like(64, LOSSLESS_SOURCE, number, 0xB41), 1 << PORT)
        bench.wait(int(A_SPAN[pace] * share))
        bench.port_cfg(PORT, rm.PORT_CTRL, CTRL & ~rm.TX_EN)
        write = len(bench.apb) - 1
        release_model(bench)
        bench.sync()
        bench.drain(200)
        bench.rd(rm.stat_reg(PORT, "TX_FLUSH"))
        bench.port_cfg(PORT, rm.PORT_CTRL, CTRL)
        after = frames.plain(200, BULK, 1000 + number, tag=0xB42)
        bench.tx(BULK, after, 1 << PORT)
        bench.sync()
        bench.drain(100)
        index = len(bench.stim.frames[LOSSLESS_SOURCE])
        late = goose_like(64, LOSSLESS_SOURCE, 100 + number, 0xB43)
        bench.tx(LOSSLESS_SOURCE, late, 1 << PORT)
        bench.sync()
        bench.drain(100)
        rounds.append((share, first, after, write, index, late))
    bench.settle()
    bench.run()
    bench.check_pacing(ingress, ports=(LOSSLESS_SOURCE,))

    log = bench.log
    out = {rx.data: rx for rx in sent_frames(log, PORT)}
    idle_latency = -1
    for share, first, after, write, index, late in rounds:
        landed = log.apb[write].cycle
        arrival = log.completed(LOSSLESS_SOURCE, index)
        if after not in out or late not in out or arrival is None:
            bench.problems.append(f"share {share}: no frame sent after TX_EN was set again")
        else:
            idle_latency = max(idle_latency, out[late].first - arrival.last)
            if out[late].first - arrival.last > LATENCY_LIMIT:
                bench.problems.append(Miss("latency", f"share {share}: GOOSE to the idle port "
                                           f"took {out[late].first - arrival.last} cycles"))
        if first not in out or out[first].last <= landed:
            bench.problems.append(f"share {share}: A not being sent when TX_EN was cleared at "
                                  f"{landed}")
        elif earliest_pick(out[first], pace) is None:
            bench.problems.append(f"share {share}: A did not leave at the MAC's pace")
        elif earliest_pick(out[first], pace) <= landed + 1:
            bench.problems.append(f"share {share}: the write at {landed} came too close to the "
                                  f"pick after A")
    if bench.model.counters[PORT]["TX_FLUSH"] != 2 * len(rounds):
        bench.problems.append(f"model flushes {bench.model.counters[PORT]['TX_FLUSH']}")
    name = f"pick_disable_{pace}" + ("" if ingress == "full" else f"_{ingress}")
    figure(f"{name}_idle_latency_max", idle_latency, "cycles")
    bench.finish(strict_ports=(PORT,))


# Reset while A is sent

RESET_CYCLES = 5


@pytest.mark.parametrize("pace", PACES)
def test_reset_meets_pick(pace):
    """Reset while port 1 sends A, with B and GOOSE queued. After the reset the port's
    first beat is the abort beat, nothing queued before the reset leaves, and a PORT_CTRL
    write to port 1 in the first cycle after the reset applies to the frames that follow."""
    stim = sim.Stim()
    for port in (BULK, LOSSLESS_SOURCE):
        stim.pace(port, "full")
    stim.wait(400)
    first = frames.plain(SIZE, BULK, 0, tag=0xB50)
    second = frames.plain(SIZE, BULK, 1, tag=0xB50)
    goose = goose_like(64, LOSSLESS_SOURCE, 0, 0xB51)
    stim.ready(PORT, "off")
    stim.tx(BULK, first, 1 << PORT)
    stim.sync()
    stim.wait(50)
    stim.tx(BULK, second, 1 << PORT)
    stim.tx(LOSSLESS_SOURCE, goose, 1 << PORT)
    stim.sync()
    stim.wait(20)
    stim.ready(PORT, PACES[pace])
    stim.rxbeat(PORT, 200)
    tagging = CTRL | rm.VLAN_TAG << rm.VLAN_SHIFT
    stim.apb_first(rm.port_reg(PORT, rm.PORT_CTRL), tagging)
    stim.reset(RESET_CYCLES)
    stim.wait(600)
    later = [frames.plain(300, BULK, 2, tag=0xB52), goose_like(64, LOSSLESS_SOURCE, 1, 0xB53)]
    stim.tx(BULK, later[0], 1 << PORT)
    stim.tx(LOSSLESS_SOURCE, later[1], 1 << PORT)
    stim.sync()
    stim.drain(500)
    stim.rd(rm.port_reg(PORT, rm.PORT_CTRL))
    stim.rd(rm.stat_reg(PORT, "TX_FRAMES"))
    stim.end()
    log = sim.run(stim, f"pick_reset_{pace}", clean=False)

    reset = log.resets[1]
    model = TmModel()
    model.apb_write(rm.port_reg(PORT, rm.PORT_CTRL), tagging)
    sim.feed_model(model, sim.completed_frames(stim, log, model, (reset.last, 1 << 62)))

    problems = sim.port_rule_problems(log)
    problems += check_first_access(log, rm.port_reg(PORT, rm.PORT_CTRL), tagging)
    problems += sim.check_aborts(log)
    problems += sim.compare_egress(model, log, (reset.last, 1 << 62))
    cut = [rx for rx in log.rx if rx.port == PORT and rx.first < reset.first < rx.last]
    if len(cut) != 1 or not first.startswith(cut[0].data[:-4]) or cut[0].data[-4:] != bytes(4):
        problems.append(f"port {PORT}: A not cut by the abort beat at the reset")
    stale = [rx for rx in log.rx if rx.port == PORT and rx.first > reset.last
             and any(rx.data[:12] == data[:12] for data in (first, second, goose))]
    if stale:
        problems.append(f"port {PORT}: {len(stale)} frames from before the reset sent after it")
    reads = [record for record in log.reads() if record.cycle > reset.last]
    if [record.data for record in reads] != [tagging, 2]:
        problems.append(f"reads after the reset {[hex(record.data) for record in reads]}")
    assert not problems, "\n".join(problems)


# A lossless class released against the opening of the window

def take_offset(pace):
    """Cycles from A's first beat out to the first cycle the port may take after A."""
    return window_opens(beat_cycles(sim.Rx(PORT, 0, 0, False, bytes(SIZE)), pace), SIZE)


# The release reaches the port about this many cycles after the wait that places it
RELEASE_LAG = 4


@pytest.mark.parametrize("pace", PACES)
def test_lossless_release_meets_window(bench, pace):
    """GOOSE for port 1 waits paused behind A, with B queued. The pause falls in a cycle
    swept over the opening of A's last 8 bytes. When it falls no later than the first cycle
    in which the port may take the frame after A, GOOSE is eligible in the cycle of that take
    and leaves ahead of B."""
    setup(bench)
    rounds = []
    start = take_offset(pace) - RELEASE_LAG
    for number, delay in enumerate(range(start - 8, start + 5)):
        bench.pause(PORT, 1 << 6)
        index = len(bench.stim.frames[LOSSLESS_SOURCE])
        goose = goose_like(64, LOSSLESS_SOURCE, number, 0xB70)
        bench.tx(LOSSLESS_SOURCE, goose, 1 << PORT)
        bench.sync()
        first, second = start_busy(bench, pace, number, 0xB71, hold_model=False)
        bench.wait(delay)
        release = bench.pause(PORT, 0)
        bench.sync()
        bench.drain(100)
        rounds.append((delay, first, second, goose, release))
    bench.settle()
    bench.run()

    log = bench.log
    out = {rx.data: rx for rx in sent_frames(log, PORT)}
    states = [(cycle, mask) for cycle, port, mask in log.pause_state if port == PORT]
    distances = set()
    for delay, first, second, goose, release in rounds:
        fallen = [cycle for cycle, mask in states if not mask and cycle >= bench.cycle_of(release)]
        if any(data not in out for data in (first, second, goose)) or not fallen:
            bench.problems.append(f"delay {delay}: a frame was not delivered or the pause not "
                                  f"logged")
            continue
        a_out, b_out, g_out = out[first], out[second], out[goose]
        earliest = earliest_pick(a_out, pace)
        if earliest is None:
            bench.problems.append(f"delay {delay}: A did not leave at the MAC's pace")
            continue
        distance = fallen[0] - earliest
        distances.add(distance)
        if g_out.first < fallen[0]:
            bench.problems.append(f"delay {delay}: GOOSE left at {g_out.first} while paused "
                                  f"until {fallen[0]}")
        if distance <= 0 and g_out.first > b_out.first:
            bench.problems.append(f"delay {delay}: GOOSE eligible from {fallen[0]}, the port "
                                  f"could take after A from {earliest}, B left first")
    wanted = set(range(-3, 2))
    if not wanted <= distances:
        bench.problems.append(f"the release never came at {sorted(wanted - distances)} cycles "
                              f"from the first take after A")
    figure(f"pick_release_{pace}_distances", f"{min(distances, default=None)}.."
           f"{max(distances, default=None)}", "cycles")
    bench.finish()


# TX_EN set in the cycle of a take while A leaves

HELD_CLASSES = 1 << 2 | 1 << 3
# Cycle from which TX_EN is set, against the cycle in which the pause of C's class falls
ENABLE_OFFSETS = range(-3, 4)
# A PORT_CTRL write sets TX_EN from the fourth cycle after its command, and a delayed pause
# change reaches the port delay + 1 cycles after its own
WRITE_EFFECT = 4


@pytest.mark.parametrize("offset", ENABLE_OFFSETS)
@pytest.mark.parametrize("pace", PACES)
def test_enable_meets_take(bench, pace, offset):
    """Port 1 has taken A and is stopped, with C (class 2) and D (class 3) queued behind it,
    both paused. TX_EN is cleared and the MAC starts pulling A. While A leaves, the pause of
    C's class falls in cycle p. C's class has never been served, so its deficit is 0 and the
    round robin needs one pass before it serves it: a disabled port takes C in p + 1. A
    PORT_CTRL write sets TX_EN from cycle p + offset. C is flushed when TX_EN was still clear
    in cycle p, the cycle before the take.
    Otherwise the port was enabled, waits for A's last 8 bytes and sends C. D's class is
    released later, and D is sent after A."""
    setup(bench)
    first = frames.plain(SIZE, BULK, 0, tag=0xB80)
    late = frames.plain(200, BULK, 1, tag=0xB80, vlan=(2, 10))
    last = frames.plain(200, BULK, 2, tag=0xB80, vlan=(3, 10))
    bench.stim.ready(PORT, "off")
    bench.tx(BULK, first, 1 << PORT)
    bench.sync()
    bench.wait(50)
    bench.pause(PORT, HELD_CLASSES)
    bench.tx(BULK, late, 1 << PORT)
    bench.tx(BULK, last, 1 << PORT)
    bench.sync()
    bench.wait(20)
    bench.port_cfg(PORT, rm.PORT_CTRL, CTRL & ~rm.TX_EN)
    disable = len(bench.apb) - 1
    bench.stim.ready(PORT, PACES[pace])
    bench.stim.rxbeat(PORT, 1)
    bench.wait(60)

    bench.stim.pause(PORT, 1 << 3, WRITE_EFFECT - 1 - offset)
    bench.port_cfg(PORT, rm.PORT_CTRL, CTRL)
    enable = len(bench.apb) - 1
    # the model takes C one round-robin pass after the fall, as the port does
    bench.at_log(lambda log: (released(log, disable), -1),
                 lambda model: model.pause(PORT, 1 << 3))
    bench.wait(40)
    bench.pause(PORT, 0)
    bench.settle()
    bench.run()

    log = bench.log
    out = {rx.data: rx for rx in sent_frames(log, PORT)}
    fall = released(log, disable)
    setting = log.apb[enable].cycle + 1
    # one pass, so the take is in fall + 1
    flushed = setting - fall >= 1
    if setting - fall != offset:
        bench.problems.append(f"TX_EN set from {setting}, {setting - fall} cycles from the "
                              f"release in {fall}, planned {offset}")
    if first not in out or last not in out:
        bench.problems.append(f"TX_EN from {setting}, C released in {fall}: A or D not sent")
        bench.finish()
        return
    a_out, d_out = out[first], out[last]
    earliest = earliest_pick(a_out, pace)
    if earliest is None or not a_out.first < fall < earliest - 2:
        bench.problems.append(f"C released in {fall}, not while A left from {a_out.first} "
                              f"with its first take after it at {earliest}")
    if (late in out) == flushed:
        bench.problems.append(f"TX_EN from {setting}, C released in {fall}: C "
                              f"{'sent' if late in out else 'not sent'}, TX_EN was "
                              f"{'clear' if flushed else 'set'} in the cycle before")
    for data, name in ((late, "C"), (last, "D")):
        if data in out and out[data].first <= a_out.last:
            bench.problems.append(f"TX_EN from {setting}: {name} started at "
                                  f"{out[data].first}, before A ended at {a_out.last}")
    if d_out.first < released_all(log, disable):
        bench.problems.append(f"TX_EN from {setting}: D left while paused")
    bench.finish()


def released(log, mark):
    """Cycle in which the pause of C's class fell, after the write of the mark."""
    after = log.apb[mark].cycle
    return next(cycle for cycle, port, mask in log.pause_state
                if port == PORT and cycle > after and mask == 1 << 3)


def released_all(log, mark):
    after = log.apb[mark].cycle
    return next(cycle for cycle, port, mask in log.pause_state
                if port == PORT and cycle > after and mask == 0)
