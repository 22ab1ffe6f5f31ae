# =============================================================================
# linkdown.py : delivery rules across LinkUp loss
# =============================================================================

from . import tlp as tlpmod
from .config import Config
from .inbound import classify
from .outbound import OutboundError, check_mem_write_tlps

PAGE = 4096
AXI_OKAY = 0
AXI_SLVERR = 2


def period_closed(link, period):
    """A link-up period is over once LinkUp has fallen after it."""
    return period < link.period or not link.link_up


# =============================================================================
# Inbound, partner to AXI master
# =============================================================================

class InboundPeriods:
    """Inbound posted writes per link-up period of the partner.

    Within one period every write TLP the partner sent reaches the AXI master
    exactly once, intact and in order. When the period ends, a TLP that was
    unacknowledged, or still queued in the block, may be lost, so the writes
    of a closed period must only form a prefix of what was sent. A write seen
    on AXI after that prefix belongs to a later period. An AXI burst must not
    be cut short, because a write already started completes in full.

    link has the partner's period counter and LinkUp flag.
    """

    def __init__(self, cfg: Config, link, include_msi=True):
        self.cfg = cfg
        self.link = link
        self.include_msi = include_msi
        self.periods = {}
        self.current = None
        self.errors = []
        self.observed = []
        self.lost_tlps = 0
        self.lost_bytes = 0
        self.torn_tlps = 0

    # expected
    def _period(self, number):
        return self.periods.setdefault(number, {"bytes": [], "bounds": set([0]), "tlp_ends": set([0]),
                                                "pos": 0, "tlps": 0})

    def link_delivered(self, raw):
        outcome, head = classify(self.cfg, raw)
        if outcome == "write" or (outcome == "msi" and self.include_msi):
            period = self._period(self.link.period)
            pairs = tlpmod.enabled_bytes(head)
            start = len(period["bytes"])
            period["bytes"].extend(pairs)
            for offset, (address, _) in enumerate(pairs):
                if offset and address % PAGE == 0:
                    period["bounds"].add(start + offset)
            period["bounds"].add(len(period["bytes"]))
            period["tlp_ends"].add(len(period["bytes"]))
            period["tlps"] += 1
            if self.current is None:
                self.current = self.link.period

    @property
    def expected(self):
        return [pair for number in sorted(self.periods) for pair in self.periods[number]["bytes"]]

    # observed
    def axi_written(self, pairs):
        self.observed.extend(pairs)
        if self.errors or not pairs:
            return
        while True:
            if self.current is None or self.current not in self.periods:
                self.errors.append(f"AXI write at {pairs[0][0]:#x} with no write sent by the partner")
                return
            period = self.periods[self.current]
            pos = period["pos"]
            if period["bytes"][pos:pos + len(pairs)] == list(pairs):
                period["pos"] = pos + len(pairs)
                period["last"] = (pairs[0][0], len(pairs))
                return
            if not period_closed(self.link, self.current):
                self._mismatch(period, pairs)
                return
            if "closed" not in period:
                self._close(self.current)
            later = [number for number in sorted(self.periods) if number > self.current]
            if not later:
                self.errors.append(f"AXI write at {pairs[0][0]:#x} of {len(pairs)} bytes after the "
                                   f"writes of link-up period {self.current} was never sent")
                return
            self.current = later[0]

    def _mismatch(self, period, pairs):
        pos = period["pos"]
        want = period["bytes"][pos:pos + len(pairs)]
        for index, (got, exp) in enumerate(zip(pairs, want)):
            if got != exp:
                self.errors.append(f"AXI byte {pos + index} of link-up period {self.current}: expected "
                                   f"{exp[0]:#x}={exp[1]:#04x}, got {got[0]:#x}={got[1]:#04x}")
                return
        self.errors.append(f"AXI write of {len(pairs)} bytes at {pairs[0][0]:#x} runs past the "
                           f"{len(period['bytes']) - pos} bytes still owed in period {self.current}")

    def _close(self, number):
        period = self.periods[number]
        period["closed"] = True
        pos = period["pos"]
        if pos not in period["bounds"]:
            start = max(end for end in period["tlp_ends"] if end <= pos)
            stop = min(end for end in period["tlp_ends"] if end > pos)
            last = period.get("last")
            self.errors.append(
                f"AXI write burst cut short at byte {pos} of link-up period {number}: the TLP of "
                f"{stop - start} bytes at {period['bytes'][start][0]:#x} reached AXI up to "
                f"{period['bytes'][pos - 1][0] + 1:#x} if at all, last burst "
                f"{last[0]:#x} of {last[1]} bytes" if last else "")
        if pos not in period["tlp_ends"]:
            self.torn_tlps += 1
        self.lost_bytes += len(period["bytes"]) - pos
        self.lost_tlps += sum(1 for end in period["tlp_ends"] if end > pos)

    def complete(self):
        """The open period has reached AXI in full, or nothing more is owed."""
        if not self.periods:
            return not self.observed
        last = max(self.periods)
        if period_closed(self.link, last):
            return True
        period = self.periods[last]
        return self.current == last and period["pos"] == len(period["bytes"])

    def finish(self):
        """At the end of a test: close every ended period, the open one must be whole."""
        for number in sorted(self.periods):
            period = self.periods[number]
            if "closed" in period or (self.current is not None and number < self.current):
                continue
            if period_closed(self.link, number):
                self._close(number)
            elif period["pos"] != len(period["bytes"]):
                self.errors.append(f"{len(period['bytes']) - period['pos']} bytes of the open "
                                   f"link-up period {number} never reached AXI")


# =============================================================================
# Outbound, AXI slave to partner
# =============================================================================

class OutboundPeriods:
    """Outbound posted writes against the memory write TLPs at the partner.

    The writes must be issued one at a time, so that their TLPs are sent in
    issue order. Each write's TLPs reach the partner in the link-up period in
    which the write was issued, in order, intact and at most once, and the
    bytes received from one write are a prefix of its enabled bytes. A write
    is cut short only when its period ended or it was answered SLVERR, and
    then none of its bytes may appear later.
    """

    def __init__(self, cfg: Config, link):
        self.cfg = cfg
        self.link = link
        self.writes = []
        self.index = 0
        self.offset = 0
        self.errors = []
        self.lost_writes = 0
        self.checks = 0

    def write_issued(self, address, data, tc=0):
        base = address + self.cfg.mem_offset
        self.writes.append({"pairs": [(base + k, b) for k, b in enumerate(data)],
                            "period": self.link.period, "resp": None, "tc": tc})
        return len(self.writes) - 1

    def response(self, index, resp):
        self.writes[index]["resp"] = resp

    def tlp_received(self, raw):
        if self.errors:
            return
        head = tlpmod.decode(raw)
        pairs = tlpmod.enabled_bytes(head)
        period = self.link.period
        while True:
            if self.index >= len(self.writes):
                self.errors.append(f"write TLP at {head.address:#x} of {len(pairs)} bytes in period "
                                   f"{period} matches no write issued")
                return
            write = self.writes[self.index]
            if write["pairs"][self.offset:self.offset + len(pairs)] == pairs:
                # the TLP rules, TC included, are those of the write it continues
                try:
                    check_mem_write_tlps(self.cfg, [(a - self.cfg.mem_offset, v) for a, v in pairs], [raw],
                                         write["tc"])
                except OutboundError as exc:
                    self.errors.append(f"write TLP at {head.address:#x}: {exc}")
                    return
                self.checks += 1
                if write["period"] != period:
                    self.errors.append(f"write TLP at {head.address:#x} reached the partner in link-up "
                                       f"period {period}, its write was issued in period {write['period']}")
                    return
                self.offset += len(pairs)
                if self.offset == len(write["pairs"]):
                    self.index += 1
                    self.offset = 0
                return
            if write["period"] >= period and write["resp"] != AXI_SLVERR:
                where = self.offset
                self.errors.append(f"write TLP at {head.address:#x} of {len(pairs)} bytes in period {period} "
                                   f"does not continue write {self.index} at byte {where} "
                                   f"(address {write['pairs'][min(where, len(write['pairs']) - 1)][0]:#x})")
                return
            if write["resp"] != AXI_SLVERR:
                self.lost_writes += 1
            self.index += 1
            self.offset = 0

    def complete(self):
        """Every write answered OKAY in the open period has reached the partner."""
        return not any(write["period"] == self.link.period and write["resp"] == AXI_OKAY
                       for write in self.writes[self.index:]) or not self.link.link_up

    def finish(self):
        """Writes of the open period must all have arrived."""
        for number, write in enumerate(self.writes[self.index:], self.index):
            if write["period"] == self.link.period and self.link.link_up and write["resp"] == AXI_OKAY:
                got = self.offset if number == self.index else 0
                self.errors.append(f"write {number} at {write['pairs'][0][0]:#x}: {got} of "
                                   f"{len(write['pairs'])} bytes reached the partner in an open period")
                return
