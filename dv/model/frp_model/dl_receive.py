# =============================================================================
# dl_receive.py : receive rules of the data link, for error counts
# =============================================================================

import collections
import struct
import zlib

SEQ_MOD = 4096
DLLP_POLY = 0xD008
DLLP_SEED = 0xFFFF


def lcrc(seq, tlp):
    return zlib.crc32(bytes([(seq >> 8) & 0x0F, seq & 0xFF]) + bytes(tlp)) & 0xFFFFFFFF


def dllp_crc(body):
    """DLLP CRC as sent: reflected 0xD008 from 0xFFFF, inverted."""
    value = DLLP_SEED
    for byte in bytes(body):
        value ^= byte
        for _ in range(8):
            value = (value >> 1) ^ DLLP_POLY if value & 1 else value >> 1
    return ~value & 0xFFFF


class DlReceiveModel:
    """What the block's receive data link makes of each packet in DL_Active.

    Packets are fed in wire order. The counts are those of the register map's
    errors BAD_TLP, BAD_DLLP, DUP_TLP and NULLIFIED, one per packet.
    """

    def __init__(self, next_rcv_seq=0):
        self.next_rcv_seq = next_rcv_seq
        self.counts = collections.Counter()

    def tlp(self, frame, err_flag):
        frame = bytes(frame)
        seq = ((frame[0] & 0x0F) << 8) | frame[1]
        body = frame[4:-4]
        got, = struct.unpack("<L", frame[-4:])

        # The LCRC covers bytes 0 and 1 as received, so a reserved bit set in
        # byte 0 fails it although the sequence number reads the same.
        want = zlib.crc32(frame[:2] + body) & 0xFFFFFFFF
        if err_flag and got == want ^ 0xFFFFFFFF:
            self.counts["nullified"] += 1
            return "nullified"
        if err_flag or got != want:
            self.counts["bad_tlp"] += 1
            return "bad"
        if seq == self.next_rcv_seq:
            self.next_rcv_seq = (seq + 1) % SEQ_MOD
            self.counts["accepted"] += 1
            return "accepted"
        if (self.next_rcv_seq - seq) % SEQ_MOD <= SEQ_MOD // 2:
            self.counts["dup_tlp"] += 1
            return "duplicate"
        self.counts["bad_tlp"] += 1
        return "ahead"

    def dllp(self, frame, err_flag):
        frame = bytes(frame)
        got, = struct.unpack("<H", frame[4:6])
        if err_flag or got != dllp_crc(frame[:4]):
            self.counts["bad_dllp"] += 1
            return "bad"
        self.counts["dllp"] += 1
        return "good"


def acknak_errors(ackd_seq, next_transmit_seq, seqs):
    """Data link protocol errors among the Acks and Naks of one beat, in slot order.

    Each must name an unacknowledged TLP or the last acknowledged one, and a
    valid one moves the last acknowledged number on, so a later one of the
    same beat that goes back is an error too.
    """
    errors = 0
    for seq in seqs:
        unacked = (next_transmit_seq - ackd_seq - 1) % SEQ_MOD
        if (seq - ackd_seq) % SEQ_MOD <= unacked:
            ackd_seq = seq
        else:
            errors += 1
    return errors
