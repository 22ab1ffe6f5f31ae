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

    The writes must be issued in order on one VC, so that their TLPs are
    sent in issue order. The block answers every AXI burst on its own, and
    the AXI master splits a write at 4 KiB boundaries and at 256 beats. A
    harness that reports each burst's AW and B handshakes (follow_bursts)
    has every burst judged alone, and each AW belongs to the oldest write
    that the bursts before it do not cover. The TLPs of a burst reach the
    partner in the link-up period of its AW handshake, in order, intact and
    at most once, and the bytes received are a prefix of its enabled bytes.
    A burst is cut short only when its period ended or it was answered
    SLVERR, and none of its bytes may arrive after that SLVERR. Without
    burst reports a write is one burst of the period in which it was issued.
    """

    def __init__(self, cfg: Config, link):
        self.cfg = cfg
        self.link = link
        self.by_burst = False
        self.writes = []
        self.bursts = []
        self.next_write = 0
        self.index = 0
        self.offset = 0
        self.pending = []
        self.stamp = 0
        self.errors = []
        self.lost_bursts = 0
        self.checks = 0

    def follow_bursts(self):
        """Take the bursts of every write from burst_started and burst_response."""
        if self.writes:
            raise ValueError("follow_bursts must come before the first write")
        self.by_burst = True

    # -------------------------------------------------------------------------
    # Writes and bursts
    # -------------------------------------------------------------------------

    def write_issued(self, address, data, tc=0):
        base = address + self.cfg.mem_offset
        write = {"pairs": [(base + k, b) for k, b in enumerate(data)], "period": self.link.period,
                 "resp": None, "tc": tc, "bursts": [], "covered": 0}
        self.writes.append(write)
        if not self.by_burst:
            self._add_burst(len(self.writes) - 1, write["pairs"])
        return len(self.writes) - 1

    def response(self, index, resp):
        """The response the AXI master gave for a whole write."""
        write = self.writes[index]
        write["resp"] = resp
        if not self.by_burst:
            self._answer(write["bursts"][0], resp)

    def burst_started(self, address, beats, beat_bytes):
        """An AW handshake of the oldest write its bursts do not cover yet, returns the burst's number."""
        # writes queued together on the AXI master take their AWs in issue order
        while self.next_write < len(self.writes) and \
                self.writes[self.next_write]["covered"] == len(self.writes[self.next_write]["pairs"]):
            self.next_write += 1
        number = self.next_write
        if number == len(self.writes):
            self.errors.append(f"AXI burst at {address:#x} with no write issued for it")
            return None
        write = self.writes[number]
        start = address + self.cfg.mem_offset
        expected = write["pairs"][write["covered"]][0]
        if start != expected:
            self.errors.append(f"AXI burst at {address:#x} of write {number}: the next byte of the write "
                               f"is at {expected - self.cfg.mem_offset:#x}")
            return None
        aligned = start - start % beat_bytes
        end = aligned + beats * beat_bytes
        if aligned // PAGE != (end - 1) // PAGE:
            self.errors.append(f"AXI burst at {address:#x} of {beats} beats crosses a 4 KiB boundary")
        count = min(end - start, len(write["pairs"]) - write["covered"])
        if end - (start + count) >= beat_bytes:
            self.errors.append(f"AXI burst at {address:#x} of {beats} beats runs a beat or more past the "
                               f"end of write {number}")
        if write["covered"] + count < len(write["pairs"]) and end % PAGE and beats < 256:
            self.errors.append(f"AXI burst at {address:#x} of {beats} beats ends inside write {number} "
                               f"short of a 4 KiB boundary")
        pairs = write["pairs"][write["covered"]:write["covered"] + count]
        write["covered"] += count
        return self._add_burst(number, pairs)

    def burst_response(self, burst, resp):
        """The B response of one burst, in the cycle of its handshake."""
        if burst is None:
            return
        self._answer(burst, resp)
        self._drain()

    def _add_burst(self, write, pairs):
        self.bursts.append({"pairs": pairs, "period": self.link.period, "resp": None, "answered": None,
                            "write": write, "tc": self.writes[write]["tc"]})
        self.writes[write]["bursts"].append(len(self.bursts) - 1)
        return len(self.bursts) - 1

    def _name(self, burst):
        write = self.bursts[burst]["write"]
        return f"burst {burst} of write {write}" if self.by_burst else f"write {write}"

    def _answer(self, burst, resp):
        self.stamp += 1
        self.bursts[burst]["resp"] = resp
        self.bursts[burst]["answered"] = self.stamp

    # -------------------------------------------------------------------------
    # TLPs at the partner
    # -------------------------------------------------------------------------

    def tlp_received(self, raw):
        if self.errors:
            return
        self.stamp += 1
        self.pending.append((raw, self.link.period, self.stamp))
        self._drain()

    def _drain(self):
        # A TLP that would skip a burst still owed its B waits for that B,
        # because the B of a burst can come after the TLPs of the next one.
        while self.pending and not self.errors:
            if not self._judge(*self.pending[0]):
                return
            self.pending.pop(0)

    def _judge(self, raw, period, stamp):
        """Match one TLP against the bursts, False while a response is still owed."""
        head = tlpmod.decode(raw)
        pairs = tlpmod.enabled_bytes(head)
        while True:
            if self.index >= len(self.bursts):
                self.errors.append(f"write TLP at {head.address:#x} of {len(pairs)} bytes in period "
                                   f"{period} matches no write issued")
                return True
            burst = self.bursts[self.index]
            name = self._name(self.index)
            if burst["pairs"][self.offset:self.offset + len(pairs)] == pairs:
                if self.by_burst and burst["resp"] == AXI_SLVERR and burst["answered"] < stamp:
                    self.errors.append(f"write TLP at {head.address:#x} reached the partner after {name} "
                                       f"was answered SLVERR")
                    return True
                # the TLP rules, TC included, are those of the write it continues
                try:
                    check_mem_write_tlps(self.cfg, [(a - self.cfg.mem_offset, v) for a, v in pairs], [raw],
                                         burst["tc"])
                except OutboundError as exc:
                    self.errors.append(f"write TLP at {head.address:#x}: {exc}")
                    return True
                self.checks += 1
                if burst["period"] != period:
                    self.errors.append(f"write TLP at {head.address:#x} reached the partner in link-up "
                                       f"period {period}, {name} was issued in period {burst['period']}")
                    return True
                self.offset += len(pairs)
                if self.offset == len(burst["pairs"]):
                    self.index += 1
                    self.offset = 0
                return True
            if self.by_burst and burst["resp"] is None:
                return False
            if burst["period"] >= period and burst["resp"] != AXI_SLVERR:
                where = self.offset
                self.errors.append(f"write TLP at {head.address:#x} of {len(pairs)} bytes in period {period} "
                                   f"does not continue {name} at byte {where} "
                                   f"(address {burst['pairs'][min(where, len(burst['pairs']) - 1)][0]:#x})")
                return True
            if burst["resp"] != AXI_SLVERR:
                self.lost_bursts += 1
            self.index += 1
            self.offset = 0

    # -------------------------------------------------------------------------
    # End checks
    # -------------------------------------------------------------------------

    def complete(self):
        """Every burst answered OKAY in the open period has reached the partner."""
        if not self.link.link_up:
            return True
        return not self.pending and not any(burst["period"] == self.link.period and burst["resp"] == AXI_OKAY
                                            for burst in self.bursts[self.index:])

    def finish(self):
        """Bursts of the open period must all have arrived, and each write must add up."""
        if self.pending:
            raw, period, _ = self.pending[0]
            self.errors.append(f"{len(self.pending)} write TLPs from {tlpmod.decode(raw).address:#x} in period "
                               f"{period} never matched, burst {self.index} was never answered")
        for number, burst in enumerate(self.bursts[self.index:], self.index):
            if burst["period"] == self.link.period and self.link.link_up and burst["resp"] == AXI_OKAY:
                got = self.offset if number == self.index else 0
                name = self._name(number)
                self.errors.append(f"{name} at {burst['pairs'][0][0]:#x}: {got} of {len(burst['pairs'])} "
                                   f"bytes reached the partner in an open period")
                break
        if self.by_burst:
            for number, write in enumerate(self.writes):
                self._check_write(number, write)

    def _check_write(self, number, write):
        where = f"write {number} at {write['pairs'][0][0] - self.cfg.mem_offset:#x}"
        if write["covered"] != len(write["pairs"]):
            self.errors.append(f"{where}: its AXI bursts carry {write['covered']} of {len(write['pairs'])} bytes")
            return
        answers = [self.bursts[burst]["resp"] for burst in write["bursts"]]
        if None in answers:
            self.errors.append(f"{where}: {answers.count(None)} of its {len(answers)} bursts had no B response")
            return
        # the AXI master gives the last response that is not OKAY
        combined = next((resp for resp in reversed(answers) if resp != AXI_OKAY), AXI_OKAY)
        if write["resp"] != combined:
            self.errors.append(f"{where}: the AXI master reported response {write['resp']}, "
                               f"its bursts got {answers}")
