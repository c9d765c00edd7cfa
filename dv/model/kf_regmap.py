# Kaifeng-TM register and counter map

NUM_PORTS = 10
NUM_EDGE = 8
NUM_CLASSES = 8
NUM_CELLS = 2048
CELL_BYTES = 128
MIN_LEN = 60
# Smallest round-robin quantum the registers accept, in bytes
QUANTUM_MIN = 1024
# A port takes its next frame once the frames it took before have this many bytes left
PICK_WINDOW_BYTES = 8
RX_BYTES_CAP = 2047
COUNTER_MASK = 0xFFFFFFFF

# Link partner response delay of the headroom rule: our frame in progress, the PFC frame,
# the cable round trip, the partner's reaction, its receive FIFO and our pipeline, in byte
# times. A byte time is 16/25 of a cycle. The partner delay is rounded up, so the slowest
# partner the rule allows still starts a frame in the last cycle short of the delay.
RESPONSE_BYTE_TIMES = 1558 + 84 + 125 + 480 + 2048
PARTNER_DELAY = -(-RESPONSE_BYTE_TIMES * 16 // 25)

# global registers
ID = 0x000
VERSION = 0x004
RED_CTRL = 0x008
STATUS = 0x00C
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
NODE_SEQ = 0x018
DDT_STATUS = 0x01C
GOOSE_TYPE = 0x020
SV_TYPE = 0x024
PTP_TYPE = 0x028
PRIO_CLASS = 0x030
LOSSLESS = 0x034
MAX_LEN = 0x038
DDT_TICK = 0x040
DDT_FORGET = 0x044
HOLDOFF = 0x048
GUAR_SIZE = 0x080
SHARED_SIZE = 0x0A0
HEAD_SIZE = 0x0A4
HEAD_PAIR = 0x0A8
ALPHA = 0x0AC
XOFF = 0x0B0
XON = 0x0B4

# per-port registers, 0x400 + 0x40 * port
PORT_BASE = 0x400
PORT_STRIDE = 0x40
PORT_CTRL = 0x00
FWD_MASK = 0x04
DEFAULT = 0x08
PFC_MAP_LO = 0x0C
PFC_MAP_HI = 0x10
QUANTUM01 = 0x14
QUANTUM23 = 0x18
QUANTUM45 = 0x1C
QUANTUM67 = 0x20
RED_ID = 0x24
PAUSE_REQ = 0x28

# PORT_CTRL fields
RX_EN = 1 << 0
TX_EN = 1 << 1
TRUST = 1 << 2
PAUSE_EN = 1 << 3
VLAN_SHIFT = 4
PCP_REMARK = 1 << 6
VLAN_KEEP = 0
VLAN_TAG = 1
VLAN_STRIP = 2

# RED_CTRL modes
MODE_OFF = 0
MODE_PRP = 1
MODE_HSR = 2

# IRQ_STATUS bits
IRQ_INIT_DONE = 1 << 0
IRQ_STASH_OVERFLOW = 1 << 1
IRQ_DROP = 1 << 2
IRQ_PAUSE = 1 << 3

# per-port counters, 0x800 + 0x40 * port
STAT_BASE = 0x800
STAT_STRIDE = 0x40
PORT_COUNTERS = (
    "RX_FRAMES",
    "RX_BYTES",
    "TX_FRAMES",
    "TX_BYTES",
    "DROP_ERROR",
    "DROP_FRAMING",
    "DROP_LONG",
    "DROP_NODEST",
    "DROP_ADMIT",
    "DROP_DUP",
    "TX_DROP",
    "TX_FLUSH",
    "PAUSE_EVENTS",
)

# block counters
DROP_CLASS = 0xC00
DUP_DISCARD = 0xC20
OWN_REMOVED = 0xC24
DDT_OVERFLOW = 0xC28
BLOCK_COUNTERS = {DUP_DISCARD: "DUP_DISCARD", OWN_REMOVED: "OWN_REMOVED", DDT_OVERFLOW: "DDT_OVERFLOW"}


def port_reg(port, offset):
    return PORT_BASE + PORT_STRIDE * port + offset


def stat_reg(port, name):
    return STAT_BASE + STAT_STRIDE * port + 4 * PORT_COUNTERS.index(name)


class Field:
    def __init__(self, mask, reset, access="RW"):
        self.mask = mask
        self.reset = reset
        self.access = access


def global_registers():
    regs = {
        ID: Field(0xFFFFFFFF, 0x4B46544D, "RO"),
        VERSION: Field(0xFFFFFFFF, 0x00010000, "RO"),
        RED_CTRL: Field(0x3, 0),
        STATUS: Field(0x0FFF0001, 0, "RO"),
        IRQ_STATUS: Field(0xF, 0, "W1C"),
        IRQ_ENABLE: Field(0xF, 0),
        NODE_SEQ: Field(0xFFFF, 0, "RO"),
        DDT_STATUS: Field(0x3F, 0, "RO"),
        GOOSE_TYPE: Field(0x0107FFFF, 0x0106_88B8),
        SV_TYPE: Field(0x0107FFFF, 0x0105_88BA),
        PTP_TYPE: Field(0x0107FFFF, 0x0107_88F7),
        PRIO_CLASS: Field(0xFFFFFF, 0xFAC688),
        LOSSLESS: Field(0xFF, 0x60),
        MAX_LEN: Field(0x7FF, 1524),
        DDT_TICK: Field(0xFFFFFF, 160000),
        DDT_FORGET: Field(0xFF, 200),
        HOLDOFF: Field(0xFFFF, 254),
        SHARED_SIZE: Field(0xFFF, 704),
        HEAD_SIZE: Field(0xFFF, 1088),
        HEAD_PAIR: Field(0xFFF, 68),
        ALPHA: Field(0x7, 3),
        XOFF: Field(0xFFF, 24),
        XON: Field(0xFFF, 16),
    }
    for cls in range(NUM_CLASSES):
        regs[GUAR_SIZE + 4 * cls] = Field(0xFFF, 32)
    return regs


def port_registers(port):
    red_id = {8: 0xA, 9: 0xB}.get(port, 0)
    regs = {
        PORT_CTRL: Field(0x7F, RX_EN | TX_EN | TRUST),
        FWD_MASK: Field(0x3FF, 0x3FF),
        DEFAULT: Field(0x7FFF, 0x001),
        PFC_MAP_LO: Field(0xFFFFFFFF, 0x08040201),
        PFC_MAP_HI: Field(0xFFFFFFFF, 0x80402010),
        QUANTUM01: Field(0xFFFFFFFF, 1536 | 1536 << 16),
        QUANTUM23: Field(0xFFFFFFFF, 1536 | 1536 << 16),
        QUANTUM45: Field(0xFFFFFFFF, 1536 | 1536 << 16),
        QUANTUM67: Field(0xFFFFFFFF, 1536 | 1536 << 16),
        RED_ID: Field(0xF, red_id),
        PAUSE_REQ: Field(0xFF, 0, "RO"),
    }
    return {port_reg(port, offset): field for offset, field in regs.items()}


# The aging sweep visits every table row within this many cycles
SWEEP_SPAN = 8 * 256


def aging_too_fast(tick, forget):
    return max(tick, 1) * (255 - forget) < SWEEP_SPAN


def refused(addr, value, values):
    if addr == DDT_TICK and aging_too_fast(value, values[DDT_FORGET]):
        return True
    if addr == DDT_FORGET and value <= 253 and aging_too_fast(values[DDT_TICK], value):
        return True
    if addr == RED_CTRL:
        return value & 0x3 == 3
    if addr == MAX_LEN:
        return not MIN_LEN <= value <= 1536
    if addr == DDT_FORGET:
        return value == 0 or value > 253
    if addr == ALPHA:
        return value == 7
    if addr == XOFF:
        return value & 0xFFF < values[XON]
    if addr == XON:
        return value & 0xFFF == 0 or value & 0xFFF > values[XOFF]
    if PORT_BASE <= addr < PORT_BASE + PORT_STRIDE * NUM_PORTS:
        port, offset = divmod(addr - PORT_BASE, PORT_STRIDE)
        if offset == PORT_CTRL:
            if port >= NUM_EDGE and value & PAUSE_EN:
                return True
            return (value >> VLAN_SHIFT) & 0x3 == 3
        if offset in (QUANTUM01, QUANTUM23, QUANTUM45, QUANTUM67):
            return value & 0xFFFF < QUANTUM_MIN or value >> 16 < QUANTUM_MIN
    return False
