# =============================================================================
# credits.py : partner credit rules of the transmit gates
# =============================================================================

from .config import FC_CPL, FC_NP, FC_P

HDR_MOD = 256
DATA_MOD = 4096

# Smallest finite advertisement, data for one 128-byte payload
MIN_HEADER = 1
MIN_DATA = {FC_P: 8, FC_NP: 1, FC_CPL: 8}


def initfc_legal(fc_type, hdr, data):
    """A partner InitFC value is legal when each field is zero (infinite) or at the minimum."""
    hdr_ok = hdr == 0 or hdr >= MIN_HEADER
    data_ok = data == 0 or data >= MIN_DATA[fc_type]
    return hdr_ok and data_ok


def available(limit, consumed, mod):
    return (limit - consumed) % mod


class GateField:
    """One credit counter of a transmit gate as the specification defines it."""

    def __init__(self, initial, mod):
        self.mod = mod
        self.infinite = initial == 0
        self.limit = initial % mod
        self.consumed = 0

    def consume(self, amount):
        self.consumed = (self.consumed + amount) % self.mod

    def can_send(self, amount):
        if self.infinite:
            return True
        return available(self.limit, (self.consumed + amount) % self.mod, self.mod) <= self.mod // 2

    def legal(self, value):
        value %= self.mod
        if self.infinite:
            return value == 0
        return available(value, self.consumed, self.mod) <= self.mod // 2

    def apply(self, value):
        if not self.infinite:
            self.limit = value % self.mod


class CreditGate:
    """Header and data counters of P, NP and Cpl after the partner's InitFC."""

    def __init__(self, advertised):
        self.fields = {t: (GateField(advertised[t][0], HDR_MOD), GateField(advertised[t][1], DATA_MOD))
                       for t in (FC_P, FC_NP, FC_CPL)}

    def consume(self, fc_type, hdr, data):
        header, payload = self.fields[fc_type]
        header.consume(hdr)
        payload.consume(data)

    def update(self, fc_type, hdr, data):
        """Apply an UpdateFC. An illegal one is a protocol error and is ignored whole."""
        header, payload = self.fields[fc_type]
        if not (header.legal(hdr) and payload.legal(data)):
            return False
        header.apply(hdr)
        payload.apply(data)
        return True
