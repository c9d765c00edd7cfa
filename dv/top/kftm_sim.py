"""Stimulus writer, runner and log reader for the Kaifeng-TM testbench."""

import fcntl
import json
import os
import re
import subprocess
import time
from collections import Counter, defaultdict
from dataclasses import dataclass, field
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("KFTM_BUILD", REPO / "build" / "tb"))
BINARY = BUILD / "obj" / "Vtb_top"
# Line and branch coverage of the RTL, one data file per run
COVERAGE = os.environ.get("KFTM_COVERAGE") == "1"
# A binary built elsewhere (the gate-level build) is run as it is and never rebuilt from the RTL
PREBUILT = os.environ.get("KFTM_PREBUILT") == "1"
NUM_PORTS = 10
ALL_PORTS = (1 << NUM_PORTS) - 1
SOURCES = ["rtl/kf_tm.f", "dv/top/files.f"]


class SimError(Exception):
    pass


# Stimulus

@dataclass
class Frame:
    port: int
    index: int
    data: bytes
    dest: int
    error: bool = False
    no_start: bool = False
    bad_keep: bool = False
    cut_beats: int = 0
    prio: int = 0
    # One more beat after the data, with tlast and tkeep 0
    empty_last: bool = False

    @property
    def framing(self):
        return self.no_start or self.bad_keep or self.empty_last or self.cut_beats > 0


class Stim:
    def __init__(self):
        self.lines = []
        self.frames = defaultdict(list)

    def comment(self, text):
        self.lines.append(f"# {text}")

    def cfg(self, addr, data, strb=0xF):
        suffix = "" if strb == 0xF else f" {strb:x}"
        self.lines.append(f"cfg {addr:x} {data & 0xFFFFFFFF:x}{suffix}")

    def rd(self, addr):
        self.lines.append(f"rd {addr:x}")

    def pace(self, port, mode):
        """Ingress MAC pacing: 1 Gb/s with the beats spread over the wire time (line) or
        each beat handed over once its bytes are in (mac), or a beat every cycle (full)."""
        assert mode in ("line", "mac", "full")
        self.lines.append(f"pace {port} {mode}")

    def tx(self, port, data, dest=ALL_PORTS, error=False, no_start=False, bad_keep=False,
           prio=None, empty_last=False):
        """Queue a frame on the ingress MAC. prio is the link partner's transmit queue."""
        data = bytes(data)
        frame = Frame(port, len(self.frames[port]), data, dest, error, no_start, bad_keep,
                      prio=prio or 0, empty_last=empty_last)
        flags = ("e" if error else "") + ("m" if no_start else "") + ("k" if bad_keep else "") \
            + ("z" if empty_last else "")
        tail = "" if prio is None else f" {prio}"
        self.lines.append(f"tx {port} {dest:x} {flags or '-'} {data.hex()}{tail}")
        self.frames[port].append(frame)
        return frame

    def cut(self, port, data, beats, dest=ALL_PORTS):
        data = bytes(data)
        assert 1 <= beats and 4 * beats <= len(data)
        frame = Frame(port, len(self.frames[port]), data, dest, cut_beats=beats)
        self.lines.append(f"cut {port} {dest:x} {beats} {data.hex()}")
        self.frames[port].append(frame)
        return frame

    def ready(self, port, mode, percent=None):
        if mode == "rand":
            self.lines.append(f"ready {port} rand {percent}")
        else:
            assert mode in ("on", "off", "line")
            self.lines.append(f"ready {port} {mode}")

    def pause(self, port, mask, delay=None):
        """Pause state of an egress port, changed delay cycles after the command when given,
        while the commands that follow go on."""
        assert 0 <= port < NUM_PORTS and 0 <= mask <= 0xFF
        assert delay is None or delay >= 0
        tail = "" if delay is None else f" {delay}"
        self.lines.append(f"pause {port} {mask:x}{tail}")

    def partner(self, port, delay):
        """Make the ingress MAC a PFC link partner that sees o_pause_req delay cycles late,
        or a plain MAC again with None."""
        assert delay is None or delay >= 1
        self.lines.append(f"pfc {port} {'off' if delay is None else delay}")

    def pause_schedule(self, port, prio, paused=None, released=None):
        """Egress link partner pausing prio for spans drawn from the paused and released
        (low, high) cycle ranges, or no schedule on the port with prio None."""
        if prio is None:
            self.lines.append(f"psched {port} off")
            return
        assert 1 <= paused[0] <= paused[1] and 1 <= released[0] <= released[1]
        self.lines.append(f"psched {port} {prio} {paused[0]} {paused[1]} {released[0]} "
                          f"{released[1]}")

    def wait(self, cycles):
        self.lines.append(f"wait {cycles}")

    def sync(self):
        self.lines.append("sync")

    def drain(self, quiet=2000):
        self.lines.append(f"drain {quiet}")

    def beat(self, port, beats):
        self.lines.append(f"beat {port} {beats}")

    def rxbeat(self, port, beats):
        self.lines.append(f"rxbeat {port} {beats}")

    def reset(self, cycles):
        self.lines.append(f"reset {cycles}")

    def apb_reset(self, access, hold, addr, data=None):
        """A write (data given) or read whose access cycle `access` is the first cycle of a
        reset of hold cycles. The master holds it through the reset, and the access set by
        apb_first, or a read of ID, starts in the first cycle after it."""
        assert access >= 1 and hold >= 1
        tail = "" if data is None else f" {data & 0xFFFFFFFF:x}"
        self.lines.append(f"apb_reset {access} {hold} {addr:x}{tail}")

    def apb_first(self, addr, data=None):
        tail = "" if data is None else f" {data & 0xFFFFFFFF:x}"
        self.lines.append(f"apb_first {addr:x}{tail}")

    def end(self):
        self.lines.append("end")

    def text(self):
        return "\n".join(self.lines) + "\n"

    def frame(self, port, index):
        return self.frames[port][index]


# Log

@dataclass
class Txq:
    port: int
    index: int
    first: int
    last: int


@dataclass
class Rx:
    port: int
    first: int
    last: int
    abort: bool
    data: bytes


@dataclass
class Apb:
    write: bool
    cycle: int
    addr: int
    data: int
    slverr: bool


@dataclass
class Reset:
    first: int
    last: int


@dataclass
class BusInReset:
    cycle: int
    psel: bool
    penable: bool
    pready: bool


@dataclass
class CutTransfer:
    setup: int
    addr: int
    access: int


@dataclass
class SimLog:
    txq: list = field(default_factory=list)
    rx: list = field(default_factory=list)
    apb: list = field(default_factory=list)
    pause: list = field(default_factory=list)
    pause_state: list = field(default_factory=list)
    partner_view: list = field(default_factory=list)
    # Cycle whose pause view a PFC partner used to pick each frame, by (port, index)
    partner_picks: dict = field(default_factory=dict)
    irq: list = field(default_factory=list)
    stall: dict = field(default_factory=dict)
    resets: list = field(default_factory=list)
    errors: list = field(default_factory=list)
    apb_waits: list = field(default_factory=list)
    tx_in_reset: list = field(default_factory=list)
    rx_ready: list = field(default_factory=list)
    bus_in_reset: list = field(default_factory=list)
    cut_transfers: list = field(default_factory=list)
    # Runs of tvalid low inside a frame at a 1 Gb/s egress MAC, as (port, first cycle,
    # cycles, cycle of the frame's first beat)
    tvalid_low: list = field(default_factory=list)
    done: int = None
    returncode: int = None
    path: Path = None

    def frames(self, port=None, after=-1):
        """Egress frames that were not aborted, per port."""
        found = defaultdict(list)
        for record in self.rx:
            if not record.abort and record.first > after:
                found[record.port].append(record.data)
        return found if port is None else found[port]

    def aborts(self, port):
        return [record for record in self.rx if record.port == port and record.abort]

    def reads(self):
        return [record for record in self.apb if not record.write]

    def writes(self):
        return [record for record in self.apb if record.write]

    def completed(self, port, index):
        for record in self.txq:
            if record.port == port and record.index == index:
                return record
        return None

    def run_problems(self):
        """Testbench errors, a bad exit or a missing end of run."""
        problems = list(self.errors)
        if self.returncode != 0:
            problems.append(f"simulator exit code {self.returncode}")
        if self.done is None:
            problems.append("no done line")
        return problems

    def check_clean(self):
        problems = self.run_problems()
        if problems:
            raise SimError(f"{self.path}: " + "; ".join(problems))


_LOG_PATTERNS = {
    "txq": re.compile(r"txq (\d+) (\d+) (\d+) (\d+)$"),
    "rx": re.compile(r"rx (\d+) (\d+) (\d+) ([01]) ([0-9a-f]+|-)$"),
    "wr": re.compile(r"wr (\d+) ([0-9a-f]+) ([0-9a-f]+) ([01])$"),
    "rd": re.compile(r"rd (\d+) ([0-9a-f]+) ([0-9a-f]+) ([01])$"),
    "pause": re.compile(r"pause (\d+) (\d+) ([0-9a-f]+)$"),
    "pstate": re.compile(r"pstate (\d+) (\d+) ([0-9a-f]+)$"),
    "pview": re.compile(r"pview (\d+) (\d+) ([0-9a-f]+)$"),
    "ppick": re.compile(r"ppick (\d+) (\d+) (\d+)$"),
    "irq": re.compile(r"irq (\d+) ([01])$"),
    "stall": re.compile(r"stall (\d+) (\d+)$"),
    "reset": re.compile(r"reset (\d+) (\d+)$"),
    "done": re.compile(r"done (\d+)$"),
    "apbwait": re.compile(r"apbwait (\d+) ([0-9a-f]+) (\d+)$"),
    "txreset": re.compile(r"txreset (\d+) (\d+)$"),
    "rxready": re.compile(r"rxready (\d+) (\d+) ([01])$"),
    "rstbus": re.compile(r"rstbus (\d+) ([01]) ([01]) ([01])$"),
    "apbcut": re.compile(r"apbcut (\d+) ([0-9a-f]+) (\d+)$"),
    "txlow": re.compile(r"txlow (\d+) (\d+) (\d+) (\d+)$"),
}


def parse_log(text):
    log = SimLog()
    for number, line in enumerate(text.splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        word = line.split()[0]
        if word == "error":
            log.errors.append(line[6:])
            continue
        pattern = _LOG_PATTERNS.get(word)
        match = pattern.match(line) if pattern else None
        if not match:
            raise SimError(f"log line {number} not understood: {line[:80]}")
        values = match.groups()
        if word == "txq":
            log.txq.append(Txq(*map(int, values)))
        elif word == "rx":
            data = b"" if values[4] == "-" else bytes.fromhex(values[4])
            log.rx.append(Rx(int(values[0]), int(values[1]), int(values[2]), values[3] == "1", data))
        elif word in ("wr", "rd"):
            log.apb.append(Apb(word == "wr", int(values[0]), int(values[1], 16),
                               int(values[2], 16), values[3] == "1"))
        elif word == "ppick":
            log.partner_picks[(int(values[1]), int(values[2]))] = int(values[0])
        elif word in ("pause", "pstate", "pview"):
            target = {"pause": log.pause, "pstate": log.pause_state, "pview": log.partner_view}
            target[word].append((int(values[0]), int(values[1]), int(values[2], 16)))
        elif word == "irq":
            log.irq.append((int(values[0]), int(values[1])))
        elif word == "stall":
            log.stall[int(values[0])] = int(values[1])
        elif word == "apbwait":
            log.apb_waits.append((int(values[0]), int(values[1], 16), int(values[2])))
        elif word == "txreset":
            log.tx_in_reset.append((int(values[0]), int(values[1])))
        elif word == "rxready":
            log.rx_ready.append((int(values[0]), int(values[1]), values[2] == "1"))
        elif word == "rstbus":
            flags = (value == "1" for value in values[1:])
            log.bus_in_reset.append(BusInReset(int(values[0]), *flags))
        elif word == "apbcut":
            log.cut_transfers.append(CutTransfer(int(values[0]), int(values[1], 16), int(values[2])))
        elif word == "txlow":
            log.tvalid_low.append(tuple(map(int, values)))
        elif word == "reset":
            log.resets.append(Reset(int(values[0]), int(values[1])))
        else:
            log.done = int(values[0])
    return log


# Build and run

def _sources():
    found = []
    pending = [REPO / name for name in SOURCES]
    while pending:
        listing = pending.pop()
        found.append(listing)
        for line in listing.read_text().split():
            if line.startswith("-f"):
                continue
            path = REPO / line
            if line.endswith(".f"):
                pending.append(path)
            else:
                found.append(path)
    return found


def build():
    """Verilate the testbench unless the binary is newer than every source."""
    if PREBUILT:
        if not BINARY.exists():
            raise SimError(f"no prebuilt testbench at {BINARY}")
        return BINARY
    sources = _sources()
    missing = [str(path) for path in sources if not path.exists()]
    if missing:
        raise SimError("missing sources: " + ", ".join(missing))

    # Parallel test workers share one build, so the first one builds and the
    # others wait on the lock and then find the binary current
    BUILD.mkdir(parents=True, exist_ok=True)
    with open(BUILD / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        return _build_locked(sources)


def _build_locked(sources):
    if BINARY.exists() and BINARY.stat().st_mtime > max(path.stat().st_mtime for path in sources):
        return BINARY
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
               "--x-assign", "unique", "--x-initial", "unique",
               "-f", "rtl/kf_tm.f", "-f", "dv/top/files.f", "--top", "tb_top",
               "-o", "Vtb_top", "--Mdir", str(BUILD / "obj"), "-j", str(os.cpu_count() or 4)]
    if COVERAGE:
        command += ["--coverage-line", "--coverage-user"]
    started = time.time()
    result = subprocess.run(command, cwd=REPO, capture_output=True, text=True)
    output = result.stdout + result.stderr
    (BUILD / "verilator.log").write_text(output)
    if result.returncode != 0 or not BINARY.exists():
        errors = [line for line in output.splitlines() if line.startswith("%Error")]
        raise SimError(f"verilator failed, see {BUILD / 'verilator.log'}: " + " / ".join(errors[:5]))

    # A source edited while the build ran must trigger the next build
    os.utime(BINARY, (started, started))
    return BINARY


def run(stim, name, seed=1, timeout=900, max_cycles=None, clean=True):
    """Run one stimulus and return the parsed log. A run that did not finish always raises,
    and one with testbench errors raises unless clean is False."""
    binary = build()
    runs = BUILD / "runs"
    runs.mkdir(parents=True, exist_ok=True)
    stim_path = runs / f"{name}.stim"
    log_path = runs / f"{name}.log"
    stim_path.write_text(stim.text() if isinstance(stim, Stim) else stim)
    if log_path.exists():
        log_path.unlink()
    command = [str(binary), f"+stim={stim_path}", f"+log={log_path}",
               "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if max_cycles:
        command.append(f"+max_cycles={max_cycles}")
    if COVERAGE:
        command.append(f"+verilator+coverage+file+{runs / (name + '.cov.dat')}")
    output = ""
    try:
        result = subprocess.run(command, cwd=runs, capture_output=True, text=True, timeout=timeout)
        returncode = result.returncode
        output = result.stdout + result.stderr
        (runs / f"{name}.out").write_text(output)
    except subprocess.TimeoutExpired:
        returncode = "timeout"
    if not log_path.exists():
        raise SimError(f"{name}: no log written (exit {returncode})\n{output[-2000:]}")
    log = parse_log(log_path.read_text())
    log.returncode = returncode
    log.path = log_path
    if returncode != 0:
        log.errors.append("simulator output: " + " / ".join(output.strip().splitlines()[-6:]))
    if clean or log.done is None or log.returncode != 0:
        log.check_clean()
    return log


# Model and comparison

def segments(log):
    """Cycle windows between resets, power-on reset included."""
    bounds = [(reset.last, nxt.first) for reset, nxt in zip(log.resets, log.resets[1:])]
    if log.resets:
        bounds.append((log.resets[-1].last, 1 << 62))
    return bounds


def completed_frames(stim, log, model=None, window=None):
    """Ingress frames taken whole inside one window, in frame pipeline order.

    Frames end in the order of their last beat. Frames ending in one cycle go
    lossless first, then by port, which needs the model for the class.
    """
    low, high = window if window else (-1, 1 << 62)
    order = []
    for record in log.txq:
        if not (low < record.first and record.last < high):
            continue
        frame = stim.frame(record.port, record.index)
        lossless = False
        if model is not None and len(frame.data) >= 14:
            lossless = model.is_lossless(model.classify(frame.port, frame.data)[2])
        order.append(((record.last, not lossless, record.port), frame))
    return [frame for _, frame in sorted(order, key=lambda item: item[0])]


def feed_model(model, frames):
    for frame in frames:
        if frame.cut_beats:
            model.rx_frame(frame.port, frame.data[:4 * frame.cut_beats], frame.dest, cut=True,
                           rx_bytes=4 * frame.cut_beats)
        else:
            model.rx_frame(frame.port, frame.data, frame.dest, error=frame.error,
                           framing=frame.bad_keep or frame.empty_last)


def compare_egress(model, log, window=None, ports=range(NUM_PORTS)):
    """Egress against the model: the same frames on every port, and in order
    within each (source port, class) group. Returns a list of problems."""
    low, high = window if window else (-1, 1 << 62)
    problems = []
    records = model.expected_records()
    for port in ports:
        want = records.get(port, [])
        got = [rx.data for rx in log.rx
               if rx.port == port and not rx.abort and low < rx.first and rx.last < high]
        missing = Counter(sent.data for sent in want) - Counter(got)
        extra = Counter(got) - Counter(sent.data for sent in want)
        for data, count in missing.items():
            problems.append(f"port {port}: missing {count}x {len(data)} B {data[:24].hex()}")
        for data, count in extra.items():
            problems.append(f"port {port}: unexpected {count}x {len(data)} B {data[:24].hex()}")
        if missing or extra:
            continue
        group_of = {}
        for sent in want:
            group_of.setdefault(sent.data, set()).add((sent.src, sent.cls))
        groups_want = defaultdict(list)
        groups_got = defaultdict(list)
        for sent in want:
            groups_want[(sent.src, sent.cls)].append(sent.data)
        for data in got:
            if len(group_of[data]) == 1:
                groups_got[next(iter(group_of[data]))].append(data)
        for group, frames in groups_want.items():
            if all(len(group_of[data]) == 1 for data in frames) and frames != groups_got[group]:
                problems.append(f"port {port}: frames from port {group[0]} class {group[1]} "
                                f"out of order")
    return problems


def check_aborts(log, ports=range(NUM_PORTS)):
    """One abort beat per port after every reset, ahead of that port's first frame."""
    problems = []
    for low, high in segments(log):
        for port in ports:
            window = [rx for rx in log.rx if rx.port == port and low < rx.last < high]
            aborts = [rx for rx in window if rx.abort]
            if len(aborts) != 1:
                problems.append(f"port {port}: {len(aborts)} abort beats after the reset ending {low}")
            elif window[0] is not aborts[0]:
                problems.append(f"port {port}: a frame ahead of the abort beat after the reset "
                                f"ending {low}")
    return problems


# Captures

def write_pcap(frames, path):
    from scapy.all import Ether, wrpcap
    wrpcap(str(path), [Ether(bytes(data)) for data in frames])


def tshark_json(path):
    result = subprocess.run(["tshark", "-r", str(path), "-T", "json"], capture_output=True,
                            text=True, check=True)
    return json.loads(result.stdout)


def tshark_fields(path, fields):
    command = ["tshark", "-r", str(path), "-T", "fields", "-E", "separator=,"]
    for name in fields:
        command += ["-e", name]
    result = subprocess.run(command, capture_output=True, text=True, check=True)
    return [line.split(",") for line in result.stdout.splitlines()]


def port_rule_problems(log):
    """Testbench errors, and APB transfers with other than their wait states (one, two
    in the statistics window)."""
    return log.run_problems() + [
        f"APB access at {addr:03x} ending in cycle {cycle} had {waits} wait states"
        for cycle, addr, waits in log.apb_waits]


# Frames

def make_frame(src, index, size, rng, dest_port=0xFF, ethertype=0x0800, pcp=None, vid=1):
    """A frame of exactly size bytes whose payload starts with its source and index."""
    from scapy.all import Dot1Q, Ether, Raw
    header = Ether(dst=f"02:00:00:00:01:{dest_port:02x}", src=f"02:00:00:00:00:{src:02x}")
    if pcp is None:
        header.type = ethertype
    else:
        header = header / Dot1Q(prio=pcp, vlan=vid, type=ethertype)
    marker = bytes([src, index >> 8 & 0xFF, index & 0xFF, 0x5A])
    room = max(size - len(bytes(header)) - len(marker), 0)
    frame = bytes(header / Raw(marker + bytes(rng.getrandbits(8) for _ in range(room))))
    return frame[:size]
