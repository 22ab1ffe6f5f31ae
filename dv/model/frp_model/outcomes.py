# =============================================================================
# outcomes.py : expected outcomes of the closure rules
# =============================================================================

import zlib

from . import tlp as tlpmod
from .transaction import AXI_DECERR, AXI_OKAY, AXI_SLVERR, TICK_CYCLES

# =============================================================================
# Outbound writes at DL_Up fall
# =============================================================================


def write_response_at_dl_down(last_w_cycle, dl_down_cycle):
    """B of an AXI slave write whose last W beat was taken in last_w_cycle.

    dl_down_cycle is the first cycle in which DL_Up is low, or None when the
    link stayed up. A beat taken in that cycle or later gets SLVERR.
    """
    if dl_down_cycle is None or last_w_cycle < dl_down_cycle:
        return AXI_OKAY
    return AXI_SLVERR


# =============================================================================
# Completion status to AXI response
# =============================================================================

CONFIGURATION_REQUESTS = ("cfg_read", "cfg_write")
REQUESTS = ("mem_read", "io_read", "io_write") + CONFIGURATION_REQUESTS
ERR_CPL_UR_CA = 16


def completion_response(status, request, cfg_ur_ones):
    """(response, all ones, CPL_UR_CA raised) of a request ended by one completion status.

    request is one of REQUESTS. A reserved status is handled as UR, all ones
    included. CRS on a request other than configuration gives DECERR like UR,
    but never all ones.
    """
    if request not in REQUESTS:
        raise ValueError(f"unknown request kind {request!r}")
    configuration = request in CONFIGURATION_REQUESTS
    ones_allowed = request == "cfg_read" and cfg_ur_ones
    if status == tlpmod.CPL_SC:
        return AXI_OKAY, False, False
    if status == tlpmod.CPL_CA:
        return AXI_SLVERR, False, True

    # CRS is a retry request of a configuration target, not an error, and is
    # not retried here.
    if status == tlpmod.CPL_CRS and configuration:
        if ones_allowed:
            return AXI_OKAY, True, False
        return AXI_SLVERR, False, False

    reserved = status not in (tlpmod.CPL_SC, tlpmod.CPL_UR, tlpmod.CPL_CRS, tlpmod.CPL_CA)
    if (status == tlpmod.CPL_UR or reserved) and ones_allowed:
        return AXI_OKAY, True, True
    return AXI_DECERR, False, True


def completion_log_choices(status, request):
    """Header log loads of a completion that ends request with status.

    None stands for no load. A completion status never loads the log: one
    that raises CPL_UR_CA is a counted error, and the Register Map (6.4)
    names the errors that load it, CPL_UR_CA not among them.
    """
    return (None,)


def read_response(status, configuration, cfg_ur_ones):
    """(response, all ones) for a single completion status of an outbound read."""
    request = "cfg_read" if configuration else "mem_read"
    response, ones, _ = completion_response(status, request, cfg_ur_ones)
    return response, ones


# =============================================================================
# Stray completions
# =============================================================================

def stray_reason(head, outstanding, root_id, request_tcs=None, tcmap=None):
    """Why a completion is unexpected, or None when it is valid.

    outstanding maps each tag in use to the bytes its read still owes.
    With request_tcs (tag to the request's TC) and a TC/VC map, a
    completion on another VC than its request is unexpected too, and that
    request then ends by its timeout.
    """
    if head.requester_id != root_id:
        return "requester"
    if head.tag not in outstanding:
        return "tag"
    if request_tcs is not None and tcmap is not None and head.tag in request_tcs:
        if tcmap.vc_of(head.tc) != tcmap.vc_of(request_tcs[head.tag]):
            return "vc"
    owed = outstanding[head.tag]
    carried = 4 * head.dw_length - (head.lower_address & 3) if head.has_data else 0
    if head.byte_count > owed or carried > owed:
        return "length"
    return None


# =============================================================================
# Completions that break their request's rules
# =============================================================================

RCB = 64


def completion_rule_break(head, kind, remaining, next_lower):
    """Why a completion with status SC breaks its request's rules, or None.

    kind is "mem_read", "dw_read" or "dw_write". remaining is the Byte Count
    the next completion of a memory read must carry, next_lower the Lower
    Address of its first byte. Such a completion has passed the early check,
    so it has used up what its read owed there, and no later completion can
    complete the read.
    """
    if kind == "dw_write":
        return "data" if head.has_data else None
    if not head.has_data:
        return "no data"
    if kind == "dw_read":
        return None if head.dw_length == 1 else "length"
    byte_count = head.byte_count or 4096
    if byte_count != remaining:
        return "byte count"
    if head.lower_address != next_lower & 0x7F:
        return "lower address"
    carried = 4 * head.dw_length - (head.lower_address & 3)
    if byte_count <= carried:
        if head.dw_length != ((head.lower_address & 3) + byte_count + 3) // 4:
            return "length"
        return None
    if (head.lower_address + carried) % RCB:
        return "rcb"
    return None


def broken_completion_response():
    """AXI response of a request ended by a completion that breaks its rules.

    The read can no longer complete, so it ends at once with the response of
    a completion that reports a failure, rather than at its timeout.
    """
    return AXI_SLVERR


# =============================================================================
# Tick timers
# =============================================================================

def tick_window(ticks):
    """Earliest and latest cycle count at which a timer of whole ticks expires.

    The tick counter runs free, so the first tick may come at once, and the
    specification leaves open whether a wait of exactly the limit has passed
    it, so the timer may also expire one tick late.
    """
    return max(ticks - 1, 0) * TICK_CYCLES, (ticks + 1) * TICK_CYCLES


# =============================================================================
# ECRC
# =============================================================================

def with_ecrc(raw, good=True):
    """The TLP with TD set and its ECRC appended, least significant byte first.

    The ECRC covers the header and data with Type bit 0 and EP taken as 1.
    """
    raw = bytearray(raw)
    raw[2] |= 0x80
    covered = bytearray(raw)
    covered[0] |= 0x01
    covered[2] |= 0x40
    ecrc = zlib.crc32(bytes(covered)) & 0xFFFFFFFF
    if not good:
        ecrc ^= 0x0000_0100
    return bytes(raw) + ecrc.to_bytes(4, "little")


def ecrc_ok(raw):
    head = tlpmod.decode(raw)
    if not head.td:
        return True
    size = (16 if head.four_dw else 12) + (4 * head.dw_length if head.has_data else 0)
    body = bytearray(raw[:size])
    body[0] |= 0x01
    body[2] |= 0x40
    return raw[size:size + 4] == (zlib.crc32(bytes(body)) & 0xFFFFFFFF).to_bytes(4, "little")
