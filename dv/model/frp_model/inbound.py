# =============================================================================
# inbound.py : TLPs from the link to expected AXI master traffic
# =============================================================================

from . import tlp as tlpmod
from .config import Config


def classify(cfg: Config, raw):
    """Outcome of an inbound TLP accepted by the data link."""
    head = tlpmod.decode(raw)
    if head.is_mem and head.has_data:
        if head.ep:
            return "drop_poisoned", head
        if cfg.msi_base <= head.address <= cfg.msi_limit:
            return "msi", head
        return "write", head
    if head.is_mem:
        return "read", head
    if head.is_cpl:
        return "completion", head
    if (head.kind & 0x18) == 0x10:
        return "message", head
    return "unsupported", head


def expected_write_bytes(cfg: Config, raw):
    """(address, value) pairs an inbound memory write puts on AXI, in order."""
    outcome, head = classify(cfg, raw)
    if outcome != "write":
        return []
    return tlpmod.enabled_bytes(head)


class InboundWriteOrder:
    """Inbound posted writes reach AXI in the order the link delivered them."""

    def __init__(self, cfg: Config):
        self.cfg = cfg
        self.expected = []
        self.observed = []
        self.errors = []

    def link_delivered(self, raw):
        self.expected.extend(expected_write_bytes(self.cfg, raw))

    def axi_written(self, pairs):
        start = len(self.observed)
        self.observed.extend(pairs)
        for index in range(start, len(self.observed)):
            if index >= len(self.expected):
                self.errors.append(f"AXI byte {index} at {self.observed[index][0]:#x} was never sent")
                break
            if self.observed[index] != self.expected[index]:
                want = self.expected[index]
                got = self.observed[index]
                self.errors.append(f"AXI byte {index}: expected {want[0]:#x}={want[1]:#04x}, "
                                   f"got {got[0]:#x}={got[1]:#04x}")
                break

    def complete(self):
        return len(self.observed) == len(self.expected)
