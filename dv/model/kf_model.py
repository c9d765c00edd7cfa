# Kaifeng-TM transaction-level reference model

from collections import deque
from dataclasses import dataclass, field

try:
    from . import kf_regmap as rm
    from .kf_frame import edit, parse, seq_offset
except ImportError:
    import kf_regmap as rm
    from kf_frame import edit, parse, seq_offset

INTERLINKS = 0x300
ALL_PORTS = (1 << rm.NUM_PORTS) - 1
DWRR_LOOP_LIMIT = 1 << 16


@dataclass
class Stored:
    ident: int
    port: int
    data: bytes
    info: object
    prio: int
    cls: int
    lossless: bool
    pausing: bool
    cells: list = field(default_factory=list)
    refs: int = 0
    seq: int | None = None
    mode: int = rm.MODE_OFF


@dataclass
class Sent:
    data: bytes
    src: int
    cls: int
    ident: int
    stored: bytes = b""
    seq: int | None = None
    seq_at: int | None = None


@dataclass
class Entry:
    arrived: int = 0
    sent: int = 0
    own: bool = False
    stamp: int = 0


class TmModel:
    def __init__(self):
        self.reset()

    def reset(self, init_done=True):
        self.regs = rm.global_registers()
        for port in range(rm.NUM_PORTS):
            self.regs.update(rm.port_registers(port))
        self.values = {addr: reg.reset for addr, reg in self.regs.items()}
        self.counters = [{name: 0 for name in rm.PORT_COUNTERS} for _ in range(rm.NUM_PORTS)]
        self.drop_class = [0] * rm.NUM_CLASSES
        self.block = {name: 0 for name in rm.BLOCK_COUNTERS.values()}
        self.init_done = init_done
        self.irq_status = rm.IRQ_INIT_DONE if init_done else 0
        self.node_seq = 0
        self.ticks = 0
        self.holdoff = self.values[rm.HOLDOFF]
        self.next_ident = 0
        self.outcomes = []

        # pools and flow control
        self.guar_used = [0] * rm.NUM_CLASSES
        self.shared_used = 0
        self.head_used = 0
        self.cells_used = 0
        self.pair_cells = {}
        self.pair_head = {}
        self.xoff = {}
        self.pause_history = [[] for _ in range(rm.NUM_PORTS)]

        # queues and scheduler
        self.queues = [[deque() for _ in range(rm.NUM_CLASSES)] for _ in range(rm.NUM_PORTS)]
        self.queue_cells = [[0] * rm.NUM_CLASSES for _ in range(rm.NUM_PORTS)]
        self.deficit = [[0] * rm.NUM_CLASSES for _ in range(rm.NUM_PORTS)]
        self.pointer = [rm.NUM_CLASSES - 1] * rm.NUM_PORTS
        self.pause_state = [0] * rm.NUM_PORTS
        self.held = set()
        self.sent = [[] for _ in range(rm.NUM_PORTS)]
        self.frames = {}

        self.table = {}

    def finish_init(self):
        self.init_done = True
        self.irq_status |= rm.IRQ_INIT_DONE

    # configuration access

    def reg(self, addr):
        return self.values[addr]

    def port_reg(self, port, offset):
        return self.values[rm.port_reg(port, offset)]

    def mode(self):
        return self.values[rm.RED_CTRL] & 0x3

    def class_of(self, prio):
        return (self.values[rm.PRIO_CLASS] >> (3 * prio)) & 0x7

    def is_lossless(self, cls):
        return bool(self.values[rm.LOSSLESS] >> cls & 1)

    def pfc_map(self, port, cls):
        full = self.port_reg(port, rm.PFC_MAP_LO) | self.port_reg(port, rm.PFC_MAP_HI) << 32
        return full >> (8 * cls) & 0xFF

    def quantum(self, port, cls):
        value = self.port_reg(port, rm.QUANTUM01 + 4 * (cls // 2))
        return value >> (16 * (cls % 2)) & 0xFFFF

    def free_cells(self):
        return rm.NUM_CELLS - self.cells_used

    def irq(self):
        return bool(self.irq_status & self.values[rm.IRQ_ENABLE])

    # APB

    def _decode_counter(self, addr):
        if rm.STAT_BASE <= addr < rm.STAT_BASE + rm.STAT_STRIDE * rm.NUM_PORTS:
            port, offset = divmod(addr - rm.STAT_BASE, rm.STAT_STRIDE)
            if offset // 4 < len(rm.PORT_COUNTERS):
                return ("port", port, rm.PORT_COUNTERS[offset // 4])
        if rm.DROP_CLASS <= addr < rm.DROP_CLASS + 4 * rm.NUM_CLASSES:
            return ("class", (addr - rm.DROP_CLASS) // 4, None)
        if addr in rm.BLOCK_COUNTERS:
            return ("block", None, rm.BLOCK_COUNTERS[addr])
        return None

    def apb_read(self, addr):
        if addr & 0x3:
            return 0, True
        counter = self._decode_counter(addr)
        if counter:
            kind, index, name = counter
            if kind == "port":
                return self.counters[index][name], False
            if kind == "class":
                return self.drop_class[index], False
            return self.block[name], False
        if addr not in self.regs:
            return 0, True
        if addr == rm.STATUS:
            return int(self.init_done) | self.free_cells() << 16, False
        if addr == rm.IRQ_STATUS:
            return self.irq_status, False
        if addr == rm.NODE_SEQ:
            return self.node_seq, False
        if rm.PORT_BASE <= addr < rm.PORT_BASE + rm.PORT_STRIDE * rm.NUM_PORTS:
            port, offset = divmod(addr - rm.PORT_BASE, rm.PORT_STRIDE)
            if offset == rm.PAUSE_REQ:
                return self.pause_req(port), False
        if addr == rm.DDT_STATUS:
            # The stash fill depends on the table hashes, which the model does not have.
            return 0, False
        return self.values[addr], False

    def apb_write(self, addr, data, strb=0xF):
        if addr & 0x3:
            return True
        counter = self._decode_counter(addr)
        if counter:
            kind, index, name = counter
            if kind == "port":
                self.counters[index][name] = 0
            elif kind == "class":
                self.drop_class[index] = 0
            else:
                self.block[name] = 0
            return False
        if addr not in self.regs:
            return True
        reg = self.regs[addr]
        byte_mask = sum(0xFF << (8 * byte) for byte in range(4) if strb >> byte & 1)
        if reg.access == "RO":
            return False
        if reg.access == "W1C":
            self.irq_status &= ~(data & byte_mask & reg.mask)
            return False
        merged = (self.values[addr] & ~byte_mask | data & byte_mask) & reg.mask
        if rm.refused(addr, merged, self.values):
            return True

        # PAUSE_EN and PFC_MAP change the request without a pair changing state
        port, offset = divmod(addr - rm.PORT_BASE, rm.PORT_STRIDE)
        mapped = 0 <= port < rm.NUM_PORTS and offset in (rm.PORT_CTRL, rm.PFC_MAP_LO, rm.PFC_MAP_HI)
        before = self.pause_req(port) if mapped else 0
        self.values[addr] = merged
        if mapped and self.pause_req(port) != before:
            self.pause_history[port].append(self.pause_req(port))
        if addr == rm.HOLDOFF:
            self.holdoff = merged
        self._serve_all()
        return False

    # time

    def tick(self, n):
        self.ticks += n
        self.holdoff = max(0, self.holdoff - n)
        forget = self.values[rm.DDT_FORGET]
        for key in [key for key, entry in self.table.items() if self.ticks - entry.stamp > forget]:
            del self.table[key]

    # egress control

    def hold(self, port, on=True):
        if on:
            self.held.add(port)
        else:
            self.held.discard(port)
            self._serve(port)

    def pause(self, port, mask):
        self.pause_together([(port, mask)])

    def pause_together(self, commands):
        """Pause commands (port, mask) of one cycle. The last mask of a port holds, and the
        ports serve only once every mask is in place."""
        for port, mask in commands:
            self.pause_state[port] = mask & 0xFF
        for port in dict(commands):
            self._serve(port)

    def pause_req(self, port):
        if not self.port_reg(port, rm.PORT_CTRL) & rm.PAUSE_EN:
            return 0
        mask = 0
        for cls in range(rm.NUM_CLASSES):
            if self.is_lossless(cls) and self.xoff.get((port, cls)):
                mask |= self.pfc_map(port, cls)
        return mask

    def expected(self):
        return {port: [sent.data for sent in self.sent[port]] for port in range(rm.NUM_PORTS)}

    def expected_records(self):
        return {port: list(self.sent[port]) for port in range(rm.NUM_PORTS)}

    # ingress

    def _count(self, port, name, amount=1):
        self.counters[port][name] = (self.counters[port][name] + amount) & rm.COUNTER_MASK

    def _drop(self, port, name, outcome, cls=None):
        self._count(port, name)
        if cls is not None:
            self.drop_class[cls] = (self.drop_class[cls] + 1) & rm.COUNTER_MASK
        self.irq_status |= rm.IRQ_DROP
        self.outcomes.append(outcome)

    def classify(self, port, data, mode=None):
        info = parse(data, self.mode() if mode is None else mode)
        ctrl = self.port_reg(port, rm.PORT_CTRL)
        if ctrl & rm.TRUST and info.tagged:
            prio = info.pcp
        else:
            prio = self.port_reg(port, rm.DEFAULT) >> 12 & 0x7
        for addr in (rm.GOOSE_TYPE, rm.SV_TYPE, rm.PTP_TYPE):
            value = self.values[addr]
            if value >> 24 & 1 and info.ethertype == value & 0xFFFF:
                prio = value >> 16 & 0x7
                break
        cls = self.class_of(prio)
        return info, prio, cls

    def rx_frame(self, port, data, dest, error=False, framing=False, cut=False, rx_bytes=None,
                 mode=None):
        """One frame at its last beat. mode is RED_CTRL.MODE in the cycle of its first beat,
        the current mode when not given."""
        data = bytes(data)
        mode = self.mode() if mode is None else mode
        ctrl = self.port_reg(port, rm.PORT_CTRL)
        if not ctrl & rm.RX_EN:
            self.outcomes.append("disabled")
            return
        self._count(port, "RX_FRAMES")
        received = len(data) if rx_bytes is None else rx_bytes
        self._count(port, "RX_BYTES", min(received, rm.RX_BYTES_CAP))
        dest &= self.port_reg(port, rm.FWD_MASK) & ~(1 << port) & ALL_PORTS

        # ingress errors, first reason wins
        if cut:
            return self._drop(port, "DROP_FRAMING", "framing")
        if error:
            return self._drop(port, "DROP_ERROR", "error")
        if framing or len(data) < rm.MIN_LEN:
            return self._drop(port, "DROP_FRAMING", "framing")
        if len(data) > self.values[rm.MAX_LEN]:
            return self._drop(port, "DROP_LONG", "long")
        if dest == 0:
            return self._drop(port, "DROP_NODEST", "nodest")

        info, prio, cls = self.classify(port, data, mode)
        lossless = self.is_lossless(cls)
        pausing = lossless and port < rm.NUM_EDGE and bool(ctrl & rm.PAUSE_EN)
        frame = Stored(self.next_ident, port, data, info, prio, cls, lossless, pausing, mode=mode)
        self.next_ident += 1

        # start of frame
        if not lossless and not self._guar_room(cls) and not any(
            self._below_threshold(d, cls) for d in self._ports(dest)
        ):
            return self._drop(port, "DROP_ADMIT", "refused", cls)

        # cells as they arrive
        ncells = -(-len(data) // rm.CELL_BYTES)
        out_of_pool = False
        for _ in range(ncells):
            pool = self._pick_pool(frame)
            if pool is None:
                out_of_pool = True
                break
            self._charge(frame, pool)
        self.frames[frame.ident] = frame
        self._update_pause(frame)
        if out_of_pool:
            self._free(frame)
            return self._drop(port, "DROP_ADMIT", "out_of_pool", cls)

        # duplicate discard lookup
        redundant = (
            mode != rm.MODE_OFF
            and port >= rm.NUM_EDGE
            and info.red == {rm.MODE_PRP: "prp", rm.MODE_HSR: "hsr"}[mode]
        )
        entry = None
        if redundant:
            key = (info.sa, info.seq)
            entry = self.table.get(key)
            if entry and entry.own:
                self.block["OWN_REMOVED"] = (self.block["OWN_REMOVED"] + 1) & rm.COUNTER_MASK
                self._free(frame)
                return self._drop(port, "DROP_DUP", "own")
            if entry:
                dest &= ~entry.sent
            if dest == 0:
                self._table_update(key, entry, port, 0, mode)
                self.block["DUP_DISCARD"] = (self.block["DUP_DISCARD"] + 1) & rm.COUNTER_MASK
                self._free(frame)
                return self._drop(port, "DROP_DUP", "duplicate")

        # hold-off after reset
        if mode != rm.MODE_OFF and port < rm.NUM_EDGE and self.holdoff > 0:
            for egress in self._ports(dest & INTERLINKS):
                self._count(egress, "TX_DROP")
                self.irq_status |= rm.IRQ_DROP
            dest &= ~INTERLINKS
            if dest == 0:
                self._free(frame)
                return self._drop(port, "DROP_ADMIT", "holdoff", cls)

        # end of frame
        kept = 0
        used_shared = "shared" in frame.cells
        for egress in self._ports(dest):
            if lossless or not used_shared or self._below_threshold(egress, cls):
                kept |= 1 << egress
            else:
                self._count(egress, "TX_DROP")
                self.irq_status |= rm.IRQ_DROP
        if redundant:
            self._table_update((info.sa, info.seq), entry, port, kept, mode)
        if kept == 0:
            self._free(frame)
            return self._drop(port, "DROP_ADMIT", "refused_end", cls)

        # sequence number and own entry
        # An edge frame that already carries a header keeps its own number.
        if mode != rm.MODE_OFF and port < rm.NUM_EDGE and kept & INTERLINKS:
            if info.red is None:
                frame.seq = self.node_seq
                self.node_seq = (self.node_seq + 1) & 0xFFFF
                carried = frame.seq
            else:
                carried = info.seq
            if mode == rm.MODE_HSR:
                self.table[(info.sa, carried)] = Entry(own=True, stamp=self.ticks)

        # enqueue
        frame.refs = bin(kept).count("1")
        for egress in self._ports(kept):
            self.queues[egress][cls].append(frame)
            self.queue_cells[egress][cls] += len(frame.cells)
        self.outcomes.append("kept")
        self._serve_all()

    def _ports(self, mask):
        return [port for port in range(rm.NUM_PORTS) if mask >> port & 1]

    # duplicate discard table

    def _table_update(self, key, entry, port, kept, mode):
        lan = 1 << (port - rm.NUM_EDGE)
        if entry is None:
            entry = Entry(stamp=self.ticks)
            self.table[key] = entry
        entry.arrived |= lan
        entry.sent |= kept
        if mode == rm.MODE_PRP and entry.arrived == 0x3:
            del self.table[key]

    # pools

    def _guar_room(self, cls):
        return self.guar_used[cls] < self.values[rm.GUAR_SIZE + 4 * cls]

    def _shared_room(self):
        return self.shared_used < self.values[rm.SHARED_SIZE]

    def threshold_x8(self):
        room = self.values[rm.SHARED_SIZE] - self.shared_used
        return max(room, 0) << self.values[rm.ALPHA]

    def _below_threshold(self, port, cls):
        return self.queue_cells[port][cls] << 3 < self.threshold_x8()

    def _pick_pool(self, frame):
        # Pool sizes can add up to more than the buffer, so a cell can find its pool open
        # and no cell free
        if self.cells_used >= rm.NUM_CELLS:
            return None
        if not frame.pausing:
            if self._guar_room(frame.cls):
                return "guar"
            if self._shared_room():
                return "shared"
            return None
        if self._shared_room():
            return "shared"
        pair = (frame.port, frame.cls)
        if self.head_used < self.values[rm.HEAD_SIZE] and self.pair_head.get(pair, 0) < self.values[rm.HEAD_PAIR]:
            return "head"
        return None

    def _charge(self, frame, pool):
        frame.cells.append(pool)
        self.cells_used += 1
        if pool == "guar":
            self.guar_used[frame.cls] += 1
        elif pool == "shared":
            self.shared_used += 1
        else:
            self.head_used += 1
            pair = (frame.port, frame.cls)
            self.pair_head[pair] = self.pair_head.get(pair, 0) + 1
        if frame.pausing:
            pair = (frame.port, frame.cls)
            self.pair_cells[pair] = self.pair_cells.get(pair, 0) + 1

    def _free(self, frame):
        pair = (frame.port, frame.cls)
        self.cells_used -= len(frame.cells)
        for pool in frame.cells:
            if pool == "guar":
                self.guar_used[frame.cls] -= 1
            elif pool == "shared":
                self.shared_used -= 1
            else:
                self.head_used -= 1
                self.pair_head[pair] -= 1
            if frame.pausing:
                self.pair_cells[pair] -= 1
        self.frames.pop(frame.ident, None)
        self._update_pause(frame)
        frame.cells = []

    def _update_pause(self, frame):
        if not frame.pausing:
            return
        pair = (frame.port, frame.cls)
        cells = self.pair_cells.get(pair, 0)
        head = self.pair_head.get(pair, 0)
        before = self.pause_req(frame.port)
        if not self.xoff.get(pair) and (cells > self.values[rm.XOFF] or head > 0):
            self.xoff[pair] = True
            self._count(frame.port, "PAUSE_EVENTS")
            self.irq_status |= rm.IRQ_PAUSE
        elif self.xoff.get(pair) and cells < self.values[rm.XON] and head == 0:
            self.xoff[pair] = False
        after = self.pause_req(frame.port)
        if after != before:
            self.pause_history[frame.port].append(after)

    # scheduler

    def _paused(self, port, cls):
        return bool(self.pause_state[port] & self.pfc_map(port, cls))

    def _eligible(self, port, cls):
        return bool(self.queues[port][cls]) and not self._paused(port, cls)

    def pick(self, port):
        lossless = [c for c in range(rm.NUM_CLASSES) if self.is_lossless(c) and self._eligible(port, c)]
        if lossless:
            return max(lossless)
        if not any(self._eligible(port, c) for c in range(rm.NUM_CLASSES) if not self.is_lossless(c)):
            return None
        deficit = self.deficit[port]
        for _ in range(DWRR_LOOP_LIMIT):
            cls = self.pointer[port]
            following = (cls - 1) % rm.NUM_CLASSES
            if self.is_lossless(cls):
                self.pointer[port] = following
            elif self._eligible(port, cls) and deficit[cls] > 0:
                deficit[cls] -= len(self.queues[port][cls][0].data)
                return cls
            elif self._eligible(port, cls):
                deficit[cls] += self.quantum(port, cls)
                self.pointer[port] = following
            elif not self.queues[port][cls]:
                deficit[cls] = 0
                self.pointer[port] = following
            else:
                self.pointer[port] = following
        raise RuntimeError(f"port {port}: round robin found no frame (zero quantum)")

    def _serve_all(self):
        for port in range(rm.NUM_PORTS):
            self._serve(port)

    def _serve(self, port):
        if port in self.held:
            return
        while True:
            cls = self.pick(port)
            if cls is None:
                return
            frame = self.queues[port][cls].popleft()
            self.queue_cells[port][cls] -= len(frame.cells)
            ctrl = self.port_reg(port, rm.PORT_CTRL)
            if ctrl & rm.TX_EN:
                data = self.edit(frame, port)
                sent = Sent(data, frame.port, frame.cls, frame.ident, frame.data)
                if frame.seq is not None and port >= rm.NUM_EDGE:
                    sent.seq = frame.seq
                    sent.seq_at = seq_offset(data, frame.mode)
                self.sent[port].append(sent)
                self._count(port, "TX_FRAMES")
                self._count(port, "TX_BYTES", len(data))
            else:
                self._count(port, "TX_FLUSH")
            frame.refs -= 1
            if frame.refs == 0:
                self._free(frame)

    def edit(self, frame, port):
        ctrl = self.port_reg(port, rm.PORT_CTRL)
        return edit(
            frame.data,
            frame.info,
            mode=frame.mode,
            egress_edge=port < rm.NUM_EDGE,
            from_edge=frame.port < rm.NUM_EDGE,
            vlan_mode=ctrl >> rm.VLAN_SHIFT & 0x3,
            remark=bool(ctrl & rm.PCP_REMARK),
            prio=frame.prio,
            vid=self.port_reg(port, rm.DEFAULT) & 0xFFF,
            red_id=self.port_reg(port, rm.RED_ID),
            seq=frame.seq,
        )
