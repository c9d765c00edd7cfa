# Shared bench for the frame-path tests: stimulus, run, model replay and checks

import sys
from collections import Counter, defaultdict
from dataclasses import replace
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[2]
for folder in ("dv/top", "dv/model", "dv/tests"):
    if str(REPO / folder) not in sys.path:
        sys.path.insert(0, str(REPO / folder))

import kf_regmap as rm  # noqa: E402
import kftm_sim  # noqa: E402
from kf_model import TmModel  # noqa: E402

# The model cannot know the stash fill, which depends on the table hashes.
UNMODELED_READS = {rm.DDT_STATUS, rm.DDT_OVERFLOW}


# Target misses by kind

class TargetMiss(AssertionError):
    """Raised when every problem of a run misses one target in one way."""

    kind = None


class LatencyMiss(TargetMiss):
    kind = "latency"


class StallMiss(TargetMiss):
    kind = "stall"


class ContinuityMiss(TargetMiss):
    kind = "continuity"


MISSES = {miss.kind: miss for miss in (LatencyMiss, StallMiss, ContinuityMiss)}


class Miss(str):
    """A problem that misses a target, of one kind. A latency miss is a lossless frame late
    at an idle port, or behind more than one frame at a busy one (target 4). A stall miss is
    an ingress port that drops o_rx_tready or falls below line rate at 1 Gb/s pacing. A
    continuity miss is tvalid low inside a frame at a 1 Gb/s MAC in a cycle in which the MAC
    took no beat, which the frame continuity rule forbids although the wire sees no gap.
    Every other problem is a plain string."""

    def __new__(cls, kind, text):
        if kind not in MISSES:
            raise ValueError(f"no target miss of kind {kind!r}")
        problem = super().__new__(cls, text)
        problem.kind = kind
        return problem


def check_problems(name, problems):
    """Raise if a run found problems. Only a run whose problems are all misses of one kind
    raises that kind's TargetMiss, which is all that a known failure accepts. Any other
    problem raises a plain assertion error, and is listed ahead of the misses."""
    if not problems:
        return
    kinds = {getattr(problem, "kind", None) for problem in problems}
    ordered = sorted(problems, key=lambda problem: isinstance(problem, Miss))
    text = f"{name}:\n" + "\n".join(ordered[:40])
    if len(kinds) == 1 and None not in kinds:
        raise MISSES[kinds.pop()](text)
    raise AssertionError(text)


# Ingress pacing and egress MAC of each pacing set. At mac pacing an ingress MAC hands a
# beat over once its bytes are in at 1 Gb/s, a beat every 2.56 cycles.
PACINGS = {"line": ("line", "line"), "full": ("full", "on"), "mac": ("mac", "line")}


def mac_span(size):
    """Cycles from first beat to last of a frame of size bytes at mac pacing, which is the
    line time of the bytes after the first beat and the FCS, give or take the rounding to
    whole cycles."""
    return {size * 16 // 25, -(-size * 16 // 25)}


class Bench:
    """One simulation run, replayed on the model in the order the log gives."""

    def __init__(self, name, seed=1):
        self.name = name
        self.seed = seed
        self.stim = kftm_sim.Stim()
        self.apb = []
        self.model = TmModel()
        self.log = None
        self.problems = []
        # RED_CTRL.MODE in the cycle of each frame's first beat, by (port, index)
        self.frame_mode = {}
        self.timed = []

    # stimulus

    def cfg(self, addr, data, strb=0xF):
        self.stim.cfg(addr, data, strb)
        self.apb.append(("cfg", addr, data, strb))

    def rd(self, addr, check=True):
        self.stim.rd(addr)
        self.apb.append(("rd", addr, check, None))

    def action(self, function):
        # A read of ID marks the cycle at which the model applies the action. The read
        # completes before the command that follows it takes effect.
        self.stim.rd(rm.ID)
        self.apb.append(("act", function, None, None))
        return len(self.apb) - 1

    def port_cfg(self, port, offset, data):
        self.cfg(rm.port_reg(port, offset), data)

    def tx(self, port, data, dest, **flags):
        return self.stim.tx(port, data, dest, **flags)

    def cut(self, port, data, beats, dest):
        return self.stim.cut(port, data, beats, dest)

    def pace(self, port, mode):
        self.stim.pace(port, mode)

    def pace_all(self, mode):
        for port in range(rm.NUM_PORTS):
            self.stim.pace(port, mode)

    def pause(self, port, mask):
        return self.pause_together([(port, mask)])

    def pause_together(self, commands):
        """Pause commands (port, mask) given in one cycle, in order, so the last one of a
        port wins."""
        mark = self.action(lambda model: model.pause_together(commands))
        for port, mask in commands:
            self.stim.pause(port, mask)
        return mark

    def pause_later(self, commands, delay):
        """Pause commands given in one cycle that take effect delay cycles later, as the
        same commands given delay cycles later would. The model applies them in that cycle."""
        mark = self.action(lambda model: None)
        for port, mask in commands:
            self.stim.pause(port, mask, delay)
        self.at_log(lambda log: (log.apb[mark].cycle + delay, -1),
                    lambda model: model.pause_together(commands))
        return mark

    def hold(self, port):
        mark = self.action(lambda model: model.hold(port, True))
        self.stim.ready(port, "off")
        return mark

    def release(self, port):
        mark = self.action(lambda model: model.hold(port, False))
        self.stim.ready(port, "on")
        return mark

    def at_log(self, locate, function):
        """Apply function to the model where locate(log) puts it, as (cycle, order). Order -1
        goes ahead of the APB writes of that cycle, 1 after the frames ending in it."""
        self.timed.append((locate, function))

    def cycle_of(self, mark):
        return self.log.apb[mark].cycle

    def sync(self):
        self.stim.sync()

    def wait(self, cycles):
        self.stim.wait(cycles)

    def drain(self, quiet=2000):
        self.stim.drain(quiet)

    def read_counters(self, ports=range(rm.NUM_PORTS), node_seq=True):
        for port in ports:
            for name in rm.PORT_COUNTERS:
                self.rd(rm.stat_reg(port, name))
        for cls in range(rm.NUM_CLASSES):
            self.rd(rm.DROP_CLASS + 4 * cls)
        for addr in rm.BLOCK_COUNTERS:
            if addr not in UNMODELED_READS:
                self.rd(addr)
        self.rd(rm.STATUS)
        self.rd(rm.NODE_SEQ, check=node_seq)

    def settle(self, ports=range(rm.NUM_PORTS), node_seq=True):
        """Let every frame in flight leave, then read the counters."""
        self.sync()
        self.drain()
        self.read_counters(ports, node_seq)

    # run and replay

    def run(self, max_cycles=None, keep_errors=False):
        """Run and replay. With keep_errors, testbench errors that leave a whole log (an
        underrun among them) become problems, so the test's own checks still run."""
        self.stim.end()
        self.log = kftm_sim.run(self.stim, self.name, seed=self.seed, max_cycles=max_cycles,
                                clean=not keep_errors)
        if keep_errors:
            self.problems.extend(kftm_sim.port_rule_problems(self.log))
        self.replay()
        return self.log

    def _lossless(self, frame):
        mode = self.frame_mode.get((frame.port, frame.index))
        _, _, cls = self.model.classify(frame.port, frame.data, mode)
        return self.model.is_lossless(cls)

    def replay(self):
        log = self.log
        records = log.apb
        if len(records) != len(self.apb):
            self.problems.append(f"{len(self.apb)} APB accesses issued, {len(records)} logged")
            return
        events = []
        for number, (request, record) in enumerate(zip(self.apb, records)):
            events.append(self._apb_event(number, request, record))
        for record in log.txq:
            frame = self.stim.frame(record.port, record.index)
            events.append((record.last, 1, record.port, "frame", frame))
            # A mode write with pready in cycle w applies to first beats from w + 1, so the
            # mode is sampled ahead of the writes of the first beat's own cycle.
            events.append((record.first, -1, record.port, "first", frame))
        for number, (locate, function) in enumerate(self.timed):
            cycle, order = locate(log)
            events.append((cycle, order, rm.NUM_PORTS + number, "call", function))
        events.sort(key=lambda item: item[:3])

        # frames ending in one cycle go lossless first, then by port
        position = 0
        while position < len(events):
            event = events[position]
            if event[3] == "apb":
                self._apply_apb(*event[4])
                position += 1
                continue
            if event[3] == "first":
                self.frame_mode[(event[4].port, event[4].index)] = self.model.mode()
                position += 1
                continue
            if event[3] == "call":
                event[4](self.model)
                position += 1
                continue
            group = [event[4]]
            while position + len(group) < len(events):
                following = events[position + len(group)]
                if following[3] != "frame" or following[0] != event[0]:
                    break
                group.append(following[4])
            group.sort(key=lambda frame: (not self._lossless(frame), frame.port))
            for frame in group:
                self._apply_frame(frame)
            position += len(group)

    def replay_after_reset(self, reset):
        """Replay, leaving out the frames cut by the reset, which the block discards, and
        return them as (port, index)."""
        cut = {(record.port, record.index) for record in self.log.txq
               if record.first <= reset.last < record.last}
        apply_frame = self._apply_frame
        self._apply_frame = lambda frame: None if (frame.port, frame.index) in cut \
            else apply_frame(frame)
        self.replay()
        return cut

    def _apb_event(self, number, request, record):
        # Ingress port settings are sampled on the first beat, so a write that lands in the
        # middle of a frame of that port is applied after the frame.
        event = (record.cycle, 0, number, "apb", (request, record))
        if request[0] != "cfg" or not rm.PORT_BASE <= request[1] < rm.PORT_BASE + rm.PORT_STRIDE * rm.NUM_PORTS:
            return event
        port, offset = divmod(request[1] - rm.PORT_BASE, rm.PORT_STRIDE)
        if offset not in (rm.PORT_CTRL, rm.FWD_MASK, rm.DEFAULT):
            return event
        for frame in self.log.txq:
            if frame.port == port and frame.first < record.cycle <= frame.last:
                return (frame.last, 2, number, "apb", (request, record))
        return event

    def _apply_frame(self, frame):
        mode = self.frame_mode.get((frame.port, frame.index))
        if frame.cut_beats:
            self.model.rx_frame(frame.port, frame.data[: 4 * frame.cut_beats], frame.dest, cut=True,
                                mode=mode)
            return
        self.model.rx_frame(frame.port, frame.data, frame.dest, error=frame.error, framing=frame.framing,
                            mode=mode)

    def _apply_apb(self, request, record):
        kind = request[0]
        if kind == "act":
            request[1](self.model)
            return
        if kind == "cfg":
            _, addr, data, strb = request
            slverr = self.model.apb_write(addr, data, strb)
            if record.slverr != slverr:
                self.problems.append(f"write {addr:03x} {data:08x}: slverr {int(record.slverr)}, model {int(slverr)}")
            return
        _, addr, check, _ = request
        data, slverr = self.model.apb_read(addr)
        if check and (record.data != data or record.slverr != slverr):
            self.problems.append(
                f"read {addr:03x} at cycle {record.cycle}: {record.data:08x}/{int(record.slverr)}, "
                f"model {data:08x}/{int(slverr)} ({register_name(addr)})"
            )

    # checks

    def egress(self):
        found = defaultdict(list)
        for record in self.log.rx:
            if not record.abort:
                found[record.port].append(record.data)
        return found

    def check_egress(self, strict_ports=()):
        """Same frames per port; in order per (source, class), or fully in order on strict ports."""
        problems = list(kftm_sim.check_aborts(self.log))
        seen = self.egress()
        expected = self.renumber(seen, self.model.expected_records(), problems)
        for port in range(rm.NUM_PORTS):
            want = expected[port]
            got = seen.get(port, [])
            if port in strict_ports:
                want_data = [record.data for record in want]
                if want_data != got:
                    problems.append(f"port {port}: order differs\n{describe(want_data, got)}")
                continue
            missing = Counter(record.data for record in want) - Counter(got)
            extra = Counter(got) - Counter(record.data for record in want)
            for data, count in missing.items():
                problems.append(f"port {port}: {count}x missing {len(data)} B {data[:24].hex()}")
            for data, count in extra.items():
                problems.append(f"port {port}: {count}x unexpected {len(data)} B {data[:24].hex()}")
            if missing or extra:
                continue
            group_of = {record.data: (record.src, record.cls) for record in want}
            streams_want = defaultdict(list)
            streams_got = defaultdict(list)
            for record in want:
                streams_want[group_of[record.data]].append(record.data)
            for data in got:
                streams_got[group_of[data]].append(data)
            for group, frames in streams_want.items():
                if frames != streams_got[group]:
                    problems.append(f"port {port}: order of source {group[0]} class {group[1]} differs")
        self.problems.extend(problems)

    def renumber(self, seen, expected, problems):
        """Give the model's numbered frames the numbers seen on the interlinks.

        The node numbers frames in the order of the frame pipeline, which for frames of
        different ingress ports need not be the order of their last beats. We accept the
        numbers seen when every numbered frame was seen, both copies agree, the numbers
        are the model's own set, and they rise per ingress port and per interlink queue.
        Otherwise the model's numbers stay and the usual compare reports the difference.
        """
        interlinks = range(rm.NUM_EDGE, rm.NUM_PORTS)
        numbered = {port: [record for record in expected[port] if record.seq_at is not None] for port in interlinks}
        model_seq = {}
        for port in interlinks:
            for record in numbered[port]:
                if model_seq.setdefault(record.ident, (record.seq, record.src)) != (record.seq, record.src):
                    return expected
        if not model_seq:
            return expected
        numbers = sorted(seq for seq, _ in model_seq.values())
        if len(set(numbers)) != len(numbers):
            return expected

        # numbers seen, matched on everything but the number
        def masked(data, at):
            return (at, data[:at] + data[at + 2 :])

        seen_seq = {}
        order = {}
        for port in interlinks:
            by_key = {masked(record.data, record.seq_at): record for record in numbered[port]}
            offsets = {key[0] for key in by_key}
            order[port] = []
            for data in seen.get(port, []):
                record = next((by_key[masked(data, at)] for at in offsets if masked(data, at) in by_key), None)
                if record is None:
                    continue
                number = int.from_bytes(data[record.seq_at : record.seq_at + 2], "big")
                if seen_seq.setdefault(record.ident, number) != number:
                    problems.append(f"port {port}: frame {record.ident} numbered {number}, other copy {seen_seq[record.ident]}")
                    return expected
                order[port].append((record.cls, record.ident))
        if set(seen_seq) != set(model_seq):
            return expected
        if sorted(seen_seq.values()) != numbers:
            problems.append(f"numbers used {sorted(seen_seq.values())[:12]}, model {numbers[:12]}")
            return expected

        # model idents rise in the order numbers were taken
        rank = {seq: ident for ident, (seq, _) in model_seq.items()}
        for source in {src for _, src in model_seq.values()}:
            idents = sorted(ident for ident, (_, src) in model_seq.items() if src == source)
            ranks = [rank[seen_seq[ident]] for ident in idents]
            if ranks != sorted(ranks):
                problems.append(f"numbers of ingress port {source} out of order")
                return expected
        for port in interlinks:
            for cls in range(rm.NUM_CLASSES):
                ranks = [rank[seen_seq[ident]] for queue, ident in order[port] if queue == cls]
                if ranks != sorted(ranks):
                    problems.append(f"port {port}: numbers of class {cls} leave out of order")
                    return expected

        renumbered = dict(expected)
        for port in interlinks:
            records = []
            for record in expected[port]:
                if record.seq_at is not None:
                    data = bytearray(record.data)
                    data[record.seq_at : record.seq_at + 2] = seen_seq[record.ident].to_bytes(2, "big")
                    record = replace(record, data=bytes(data), seq=seen_seq[record.ident])
                records.append(record)
            renumbered[port] = records
        return renumbered

    def check_no_stall(self, ports=range(rm.NUM_PORTS)):
        """At 1 Gb/s pacing o_rx_tready never falls after init."""
        stalls = {port: cycles for port, cycles in self.log.stall.items()
                  if cycles and port in ports}
        if len(self.log.stall) != rm.NUM_PORTS:
            self.problems.append(f"stall lines for {len(self.log.stall)} ports")
        if stalls:
            self.problems.append(Miss("stall", f"ingress stalled at line rate: {stalls}"))

    def check_pacing(self, pacing, ports=range(rm.NUM_PORTS)):
        """At mac pacing, no stall and every last beat where the pacing puts it, so that a
        mac set which ran at another pace is never taken for one. ports are those that the
        set paces."""
        if PACINGS[pacing][0] != "mac":
            return
        self.check_no_stall(ports)
        for record in self.log.txq:
            if record.port not in ports:
                continue
            # A stall pushes the beats back and is reported on its own
            if self.log.stall.get(record.port):
                continue
            span = record.last - record.first
            if span not in mac_span(len(self.stim.frame(record.port, record.index).data)):
                self.problems.append(f"port {record.port} frame {record.index}: last beat "
                                     f"{span} cycles after the first at mac pacing")

    def check(self):
        check_problems(self.name, self.problems)

    def finish(self, strict_ports=()):
        self.check_egress(strict_ports)
        self.check()


def describe(want, got, limit=12):
    lines = []
    for index in range(min(max(len(want), len(got)), limit)):
        left = want[index][:16].hex() if index < len(want) else "-"
        right = got[index][:16].hex() if index < len(got) else "-"
        lines.append(f"  {index:3d} model {left}  seen {right}")
    return "\n".join(lines)


def register_name(addr):
    if rm.STAT_BASE <= addr < rm.STAT_BASE + rm.STAT_STRIDE * rm.NUM_PORTS:
        port, offset = divmod(addr - rm.STAT_BASE, rm.STAT_STRIDE)
        if offset // 4 < len(rm.PORT_COUNTERS):
            return f"{rm.PORT_COUNTERS[offset // 4]}[{port}]"
    if rm.DROP_CLASS <= addr < rm.DROP_CLASS + 32:
        return f"DROP_CLASS[{(addr - rm.DROP_CLASS) // 4}]"
    names = {getattr(rm, name): name for name in GLOBAL_NAMES}
    return rm.BLOCK_COUNTERS.get(addr) or names.get(addr, "register")


GLOBAL_NAMES = ("ID", "VERSION", "RED_CTRL", "STATUS", "IRQ_STATUS", "IRQ_ENABLE", "NODE_SEQ",
                "DDT_STATUS", "GOOSE_TYPE", "SV_TYPE", "PTP_TYPE", "PRIO_CLASS", "LOSSLESS",
                "MAX_LEN", "DDT_TICK", "DDT_FORGET", "HOLDOFF", "SHARED_SIZE", "HEAD_SIZE",
                "HEAD_PAIR", "ALPHA", "XOFF", "XON")


@pytest.fixture
def bench(request):
    name = request.node.name.replace("[", "_").replace("]", "").replace("/", "_")
    return Bench(name)


def pytest_configure(config):
    config.addinivalue_line("markers", "long: runs for minutes; deselect with -m 'not long'")


# Tests that fail against a target the design misses today. Each line of
# known_failures.txt names a test (a node id, or its prefix before '['), the kind of
# target miss it shows and the README's known issue. Such a test still runs and must
# fail with a TargetMiss of that kind alone. A pass, or any other problem, fails the
# suite.
KNOWN_FAILURES = Path(__file__).with_name("known_failures.txt")


def known_failures():
    entries = {}
    for number, line in enumerate(KNOWN_FAILURES.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t", 2)
        if len(fields) != 3 or fields[1] not in MISSES or not fields[2].strip():
            raise pytest.UsageError(f"{KNOWN_FAILURES.name} line {number}: not a test, a kind "
                                    f"({', '.join(MISSES)}) and a reason separated by tabs")
        test, kind, reason = fields
        if test in entries:
            raise pytest.UsageError(f"{KNOWN_FAILURES.name} line {number}: {test} listed twice")
        entries[test] = (MISSES[kind], reason)
    return entries


def pytest_collection_modifyitems(config, items):
    entries = known_failures()
    for item in items:
        test = item.nodeid.split("/")[-1]
        entry = entries.get(test) or entries.get(test.split("[", 1)[0])
        if entry:
            miss, reason = entry
            item.add_marker(pytest.mark.xfail(reason=reason, strict=True, raises=miss))
