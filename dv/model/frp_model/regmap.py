# =============================================================================
# regmap.py : register map, reset values and access rules
# =============================================================================

from dataclasses import dataclass

from . import tlp as tlpmod
from . import vc as vcmod

RW, RO, W1C, WO, RC = "RW", "RO", "W1C", "WO", "RC"

ERRORS = 25
FW_WINDOWS = 16
FW_STRIDE = 0x20


@dataclass(frozen=True)
class Register:
    offset: int
    name: str
    reset: int
    writable: int = 0      # RW bits
    clear: int = 0         # W1C bits
    read_clear: bool = False
    clear_on_read: bool = False  # RRC, a read returns the value and clears it
    live: bool = False     # follows block state, reset value holds only while idle
    rc_fields: tuple = ()  # masks of the RC fields, each cleared whole by a strobed lane


# =============================================================================
# Map
# =============================================================================

def _map():
    regs = [
        Register(0x000, "ID",             0x00465250),
        Register(0x004, "VERSION",        0x00010001),
        Register(0x010, "CTRL",           0x0000221F, writable=0x0000773F),
        Register(0x014, "ROOT_ID",        0x00000000, writable=0x0000FFFF),
        Register(0x018, "LINK_STATUS",    0x00000000, live=True),
        Register(0x01C, "CTM_COUNT",      0x00000000, read_clear=True,
                 rc_fields=(0x0000FFFF, 0xFFFF0000)),
        Register(0x020, "ACK_LATENCY",    0x00000080, writable=0x0000FFFF),
        Register(0x024, "REPLAY_TIMEOUT", 0x00000400, writable=0x0000FFFF),
        Register(0x028, "FC_RESEND",      0x00000100, writable=0x0000FFFF),
        Register(0x02C, "INIT_TIMEOUT",   0x00010000, writable=0x00FFFFFF),
        Register(0x030, "UPDFC_INTERVAL", 0x00001000, writable=0x0000FFFF),
        Register(0x034, "CPL_TIMEOUT",    0x00000400, writable=0x0000FFFF),
        Register(0x038, "QUARANTINE",     0x00000004, writable=0x0000FFFF),
        Register(0x03C, "STARVE_LIMIT",   0x00000000, writable=0x00FFFFFF),
        Register(0x040, "MEM_BASE_LO",    0x00000000, writable=0xFFFFFFFF),
        Register(0x044, "MEM_BASE_HI",    0x00000000, writable=0xFFFFFFFF),
        Register(0x048, "MEM_LIMIT_LO",   0xFFFFFFFF, writable=0xFFFFFFFF),
        Register(0x04C, "MEM_LIMIT_HI",   0x000000FF, writable=0xFFFFFFFF),
        Register(0x050, "MEM_OFFSET_LO",  0x00000000, writable=0xFFFFF000),
        Register(0x054, "MEM_OFFSET_HI",  0x00000000, writable=0xFFFFFFFF),
        Register(0x058, "IO_BASE_LO",     0x00000000, writable=0xFFFFFFFF),
        Register(0x05C, "IO_BASE_HI",     0x00000200, writable=0xFFFFFFFF),
        Register(0x060, "IO_LIMIT_LO",    0x0000FFFF, writable=0xFFFFFFFF),
        Register(0x064, "IO_LIMIT_HI",    0x00000200, writable=0xFFFFFFFF),
        Register(0x068, "ECAM_BASE_LO",   0x00000000, writable=0xFFFFFFFF),
        Register(0x06C, "ECAM_BASE_HI",   0x00000100, writable=0xFFFFFFFF),
        Register(0x070, "ECAM_BUS",       0x00000110, writable=0x0000FFFF),
        Register(0x078, "MSI_BASE_LO",    0xFEE00000, writable=0xFFFFFFFF),
        Register(0x07C, "MSI_BASE_HI",    0x00000000, writable=0xFFFFFFFF),
        Register(0x080, "MSI_LIMIT_LO",   0xFEEFFFFF, writable=0xFFFFFFFF),
        Register(0x084, "MSI_LIMIT_HI",   0x00000000, writable=0xFFFFFFFF),
        Register(0x088, "DISCARD_COUNT",  0x00000000, clear_on_read=True, live=True),
        Register(0x090, "VC_CTRL",        0x00000100, writable=0x00FEFE01),
        Register(0x094, "VC_ARB",         0x00000000, writable=0x003F003F),
        Register(0x098, "VC1_SHARE",      0x00400020, writable=0x01FF01FF),
        Register(0x09C, "VC_STATUS",      0x00000010, live=True),
        Register(0x0A0, "VC_DISCARD",     0x00000000, read_clear=True, live=True,
                 rc_fields=(0x0000FFFF,)),
        Register(0x100, "ERR_STATUS",     0x00000000, clear=0x01FFFFFF),
        Register(0x104, "ERR_MASK",       0x00000000, writable=0x01FFFFFF),
        Register(0x108, "ERR_SEVERITY",   0x01040760, writable=0x0186FF60),
        Register(0x10C, "ROOT_STATUS",    0x00000000, clear=0x00000007),
        Register(0x110, "HDR_LOG_CTRL",   0x00000000, clear=0x00000001),
        Register(0x114, "PME_STATUS",     0x00000000, clear=0x00000001),
        Register(0x118, "INTX_STATUS",    0x00000000, live=True),
    ]
    regs += [Register(0x120 + 4 * k, f"HDR_LOG_DW{k}", 0) for k in range(4)]
    regs += [Register(0x180 + 4 * e, f"ERR_COUNT{e}", 0, read_clear=True, rc_fields=(0x0000FFFF,))
             for e in range(ERRORS)]
    for n in range(FW_WINDOWS):
        base = 0x200 + FW_STRIDE * n
        first = n == 0
        regs += [
            Register(base + 0x00, f"FW{n}_BASE_LO",  0x00000000, writable=0xFFFFF000),
            Register(base + 0x04, f"FW{n}_BASE_HI",  0x00000000, writable=0xFFFFFFFF),
            Register(base + 0x08, f"FW{n}_LIMIT_LO", 0xFFFFFFFF if first else 0x00000FFF,
                     writable=0xFFFFF000),
            Register(base + 0x0C, f"FW{n}_LIMIT_HI", 0xFFFFFFFF if first else 0x00000000,
                     writable=0xFFFFFFFF),
            Register(base + 0x10, f"FW{n}_CTRL",     0x00000007 if first else 0x00000000,
                     writable=0x00000007),
        ]
    return regs


REGISTERS = _map()
BY_OFFSET = {reg.offset: reg for reg in REGISTERS}
BY_NAME = {reg.name: reg for reg in REGISTERS}

ADDRESS_SPACE = 0x1000

# CTRL fields
CTRL_TAG10 = 1 << 0
CTRL_RO = 1 << 1
CTRL_IDO = 1 << 2
CTRL_CFG_UR_ONES = 1 << 3
CTRL_AUTO_RESTART = 1 << 4
CTRL_FATAL_MSG_CONTAIN = 1 << 5
CTRL_MRRS_MASK = 0x700
CTRL_MPS_SHIFT = 12
CTRL_MPS_MASK = 0x7000
CTRL_MPS_CODES = 3
CTRL_RELEASE = 1 << 16
CTRL_RETRAIN = 1 << 17

# LINK_STATUS fields
LS_DL_STATE = 0x3
LS_DL_UP = 1 << 2
LS_LINK_IDLE = 1 << 3
LS_CTM_ACTIVE = 1 << 4
LS_CTM_WAIT = 1 << 5
DL_ACTIVE = 3

HDR_LOG_VALID = 1 << 0
HDR_LOG_ERROR_SHIFT = 8
HDR_LOG_ERROR_MASK = 0x1F00


def unmapped_offsets():
    """Every word offset that no register occupies."""
    return [offset for offset in range(0, ADDRESS_SPACE, 4) if offset not in BY_OFFSET]


def strobe_mask(strobe):
    return sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)


def after_read(reg, value):
    """Value left in a register by a read that returned value."""
    return 0 if reg.clear_on_read else value


def after_write(reg, old, value, strobe=0xF):
    """Value read back after a write, from the access type of each bit."""
    lanes = strobe_mask(strobe)
    if reg.read_clear:
        # Register Map 1: a low lane keeps its bits, and a strobed lane clears its whole field
        new = old
        for field in reg.rc_fields or (0xFFFFFFFF,):
            if lanes & field:
                new &= ~field
        return new
    if reg.name == "VC_CTRL":
        return vcmod.vc_ctrl_write(old, value, strobe)[0]
    writable = reg.writable
    if reg.name == "CTRL" and (value & CTRL_MPS_MASK) >> CTRL_MPS_SHIFT >= CTRL_MPS_CODES:
        # a reserved MPS code leaves the field as it was
        writable &= ~CTRL_MPS_MASK
    new = (old & ~(writable & lanes)) | (value & writable & lanes)
    return new & ~(value & reg.clear & lanes)


def write_error(reg, old, value, strobe=0xF):
    """True when a write to a mapped register completes with PSLVERR."""
    if reg.name == "VC_CTRL":
        return vcmod.vc_ctrl_write(old, value, strobe)[1]
    return False


def vc_status(vc_ctrl, channel=None, idle=True):
    """VC_STATUS for a VC_CTRL value and the VC1 state of the link.

    Without a channel the link is taken as not in DL_Active, so VC1 is not
    in use and vc1_pending follows vc1_en (Register Map, section 8.4).
    """
    if channel is None:
        channel = vcmod.Vc1Channel()
        if vc_ctrl & vcmod.VC_CTRL_VC1_EN:
            channel.enable()
    elif bool(vc_ctrl & vcmod.VC_CTRL_VC1_EN) != channel.enabled:
        raise ValueError(f"VC_CTRL {vc_ctrl:#x} and the VC1 channel disagree on vc1_en")
    return channel.status(idle)


def ctrl_mps(value):
    """MPS in bytes held in a CTRL value."""
    return 128 << ((value & CTRL_MPS_MASK) >> CTRL_MPS_SHIFT)


# =============================================================================
# Errors
# =============================================================================

COR, UNCOR, COUNTED, MESSAGE = "correctable", "uncorrectable", "counted", "message"

ERROR_CLASS = {
    0: COR, 1: COR, 2: COR, 3: COR, 4: COUNTED,
    5: UNCOR, 6: UNCOR, 7: COUNTED, 8: UNCOR, 9: UNCOR,
    10: UNCOR, 11: UNCOR, 12: UNCOR, 13: UNCOR, 14: UNCOR,
    15: UNCOR, 16: COUNTED, 17: UNCOR, 18: UNCOR,
    19: MESSAGE, 20: MESSAGE, 21: MESSAGE, 22: COUNTED, 23: UNCOR, 24: UNCOR,
}
SEVERITY_RESET = 0x01040760
COUNT_MAX = 0xFFFF


class ErrorModel:
    """Status, counters and output levels of the register map's error section."""

    def __init__(self):
        self.status = 0
        self.mask = 0
        self.severity = SEVERITY_RESET
        self.counts = [0] * ERRORS

    def report(self, error, times=1):
        self.status |= 1 << error
        self.counts[error] = min(self.counts[error] + times, COUNT_MAX)

    def clear_status(self, bits, strobe=0xF):
        self.status &= ~(bits & strobe_mask(strobe))

    def levels(self):
        """(err_cor_o, err_nonfatal_o, err_fatal_o) for the current state."""
        live = self.status & ~self.mask
        cor = nonfatal = fatal = 0
        for error in range(ERRORS):
            if not live >> error & 1:
                continue
            kind = ERROR_CLASS[error]
            if kind == COR or error == 19:
                cor = 1
            elif kind == UNCOR:
                if self.severity >> error & 1:
                    fatal = 1
                else:
                    nonfatal = 1
            elif error == 20:
                nonfatal = 1
            elif error == 21:
                fatal = 1
        return cor, nonfatal, fatal

    def starts_containment(self, error, fatal_msg_contain=False):
        if error == 6:
            return True
        if self.mask >> error & 1:
            return False
        if ERROR_CLASS[error] == UNCOR:
            return bool(self.severity >> error & 1)
        return error == 21 and fatal_msg_contain


def header_log_dws(raw):
    """HDR_LOG_DW0 to DW3 for a TLP: header byte 0 in bits [31:24], 3-DW headers end in zero."""
    four_dw = bool(raw[0] >> 5 & 0b001)
    size = 16 if four_dw else 12
    head = bytes(raw[:size]) + bytes(16 - size)
    return [int.from_bytes(head[4 * k:4 * k + 4], "big") for k in range(4)]


class HeaderLog:
    """First-error header log, kept as every state the documents allow.

    Where the documents leave open whether an error loads the log, a capture
    gives two states, and each read of the log keeps those it matches.
    """

    def __init__(self):
        self.states = {(False, 0, (0, 0, 0, 0))}

    def capture(self, raw, errors):
        """A TLP that may load the log under any of errors, None for no load."""
        dws = tuple(header_log_dws(raw))
        states = set()
        for valid, error, held in self.states:
            for choice in errors:
                if choice is None or valid:
                    states.add((valid, error, held))
                else:
                    states.add((True, choice, dws))
        self.states = states

    def rearm(self):
        self.states = {(False, error, held) for _, error, held in self.states}

    def matches(self, control, dws):
        """Keep the states that a read of HDR_LOG_CTRL and the four DWs matches.

        The error field and the DWs keep their values after a re-arm
        (Register Map, section 6.4).
        """
        valid = bool(control & HDR_LOG_VALID)
        error = (control & HDR_LOG_ERROR_MASK) >> HDR_LOG_ERROR_SHIFT
        kept = {state for state in self.states
                if state[0] == valid and state[1] == error and state[2] == tuple(dws)}
        if kept:
            self.states = kept
        return bool(kept)

    def describe(self):
        return " or ".join(f"valid {int(valid)} error {error if valid else '-'} "
                           f"[{' '.join(f'{dw:08x}' for dw in held)}]"
                           for valid, error, held in sorted(self.states))


# =============================================================================
# Inbound firewall
# =============================================================================

PAGE = 4096


@dataclass
class Window:
    base: int = 0
    limit: int = 0xFFF
    enable: bool = False
    read: bool = False
    write: bool = False


class Firewall:
    """Inbound access check: every byte in one enabled window of that direction."""

    def __init__(self):
        self.windows = [Window() for _ in range(FW_WINDOWS)]
        self.windows[0] = Window(0, (1 << 64) - 1, True, True, True)

    def program(self, index, base, limit, control):
        self.windows[index] = Window(base & ~(PAGE - 1), limit | (PAGE - 1),
                                     bool(control & 1), bool(control & 2), bool(control & 4))

    def allows(self, address, length, write):
        last = address + length - 1
        for window in self.windows:
            if not window.enable or not (window.write if write else window.read):
                continue
            if window.base <= address and last <= window.limit:
                return True
        return False


# =============================================================================
# Inbound memory writes
# =============================================================================

def inbound_write_outcome(cfg, firewall, raw):
    """What happens to an inbound TLP that the data link accepted, for memory writes."""
    head = tlpmod.decode(raw)
    if not (head.is_mem and head.has_data):
        return "other"
    if 4 * head.dw_length > cfg.mps or len(head.data) != 4 * head.dw_length:
        return "malformed"
    if head.ep:
        return "poisoned"
    size = len(tlpmod.enabled_bytes(head))
    if not firewall.allows(head.address, size, write=True):
        return "unsupported"
    if cfg.msi_base <= head.address <= cfg.msi_limit:
        return "msi"
    return "write"
