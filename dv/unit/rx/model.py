#!/usr/bin/env python3
"""Received frames and their expected fate, for the receive path testbench.

Frames are built with scapy (Ether, IP, UDP, BTH, extended headers, payload and scapy's
ICRC) and then classified by an independent model of the receive classification rules.
One file is written per NUM_QP value, frames_<NUM_QP>.hex:

  <num_qp> <local_ip> <pkey>
  <state entries>, then per entry "<qpn> <allocated> <state> <gen>"
  <frame count>, then per frame one line of fields (see FIELDS) followed by one line per
  64-byte beat, 128 hex digits with byte 0 of the beat in the last two digits.

Bytes past the end of a frame read as zero in every header check.
"""

import argparse
import random
import sys
import zlib
from pathlib import Path

from scapy.compat import raw
from scapy.contrib.roce import BTH
from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import ARP, Dot1Q, Ether
from scapy.packet import Raw
from scapy.utils import checksum

BEAT = 64
ETH = 14
IPV4 = 20
UDP_BYTES = 8
BTH_BYTES = 12
ICRC = 4
BASE = ETH + IPV4 + UDP_BYTES + BTH_BYTES
MIN_PACKET = IPV4 + UDP_BYTES + BTH_BYTES + ICRC
LARGEST = 4224
ROCE_PORT = 4791

# Outcome codes shared with the testbench
DROP_MAC, DROP_BUF, DROP_CSUM, DROP_ICRC, DROP_STATE, EXCEPTION, RESPONDER, TRACKER = range(8)
OUTCOME_NAMES = ["mac", "buf", "csum", "icrc", "state", "exc", "resp", "retx"]

# Exception reasons
NOT_IPV4, IP_HEADER, NOT_ROCE, NOT_LOCAL, MALFORMED = 1, 2, 3, 4, 5
QP0, QP1, BAD_BTH, BAD_OPCODE, UNKNOWN_QP = 6, 7, 8, 9, 10

# QP states
RST, INIT, RTR, RTS, SQD, SQE, ERR = range(7)

# Extended header bytes after the BTH, by RC opcode
EXT_BYTES = {
    0x00: 0, 0x01: 0, 0x02: 0, 0x03: 4, 0x04: 0, 0x05: 4,
    0x06: 16, 0x07: 0, 0x08: 0, 0x09: 4, 0x0A: 16, 0x0B: 20, 0x0C: 16,
    0x0D: 4, 0x0E: 0, 0x0F: 4, 0x10: 4, 0x11: 4, 0x12: 12,
}
RETH_OPCODES = {0x06, 0x0A, 0x0B, 0x0C}
AETH_OPCODES = {0x0D, 0x0F, 0x10, 0x11, 0x12}
REQUESTS = [0x00, 0x01, 0x02, 0x04, 0x06, 0x07, 0x08, 0x0A, 0x0C]
RESPONSES = [0x0D, 0x0E, 0x0F, 0x10, 0x11]
NO_PAYLOAD = {0x0C, 0x11, 0x12}

# Set numbers, one per testbench phase
SET_MIX, SET_MIN, SET_EXC_MAX, SET_EXC_FILL, SET_BIG, SET_LATENCY, SET_RESET = range(7)


def be(data, first, count):
    return int.from_bytes(data[first:first + count], "big")


def masked_icrc(packet):
    """CRC-32 over the IPv4 packet without its ICRC, invariant fields set to ones."""
    body = bytearray(packet[:-ICRC])
    for index in (1, 8, 10, 11, IPV4 + 6, IPV4 + 7, IPV4 + UDP_BYTES + 4):
        body[index] = 0xFF
    return zlib.crc32(b"\xff" * 8 + bytes(body))


def pkey_match(received, local):
    return (received & 0x7FFF) == (local & 0x7FFF) and bool((received | local) & 0x8000)


def classify(frame, tuser, table, num_qp, local_ip, local_pkey):
    """Apply the receive classification rules in order; return (outcome, reason, fields)."""
    length = len(frame)
    data = frame + bytes(max(0, 80 - length))
    if tuser:
        return DROP_MAC, 0, None
    if length > LARGEST:
        return DROP_BUF, 0, None
    if length < ETH or be(data, 12, 2) != 0x0800:
        return EXCEPTION, NOT_IPV4, None
    if data[14] != 0x45 or data[20] & 0x20 or (be(data, 20, 2) & 0x1FFF):
        return EXCEPTION, IP_HEADER, None
    total = be(data, 16, 2)
    if length < ETH + IPV4 or total < IPV4 or length < ETH + total:
        return EXCEPTION, MALFORMED, None
    if checksum(bytes(data[14:34])) != 0:
        return DROP_CSUM, 0, None
    if data[23] != 17 or be(data, 36, 2) != ROCE_PORT:
        return EXCEPTION, NOT_ROCE, None
    if be(data, 30, 4) != local_ip:
        return EXCEPTION, NOT_LOCAL, None
    opcode = data[42]
    ext = EXT_BYTES.get(opcode, 0)
    pad = (data[43] >> 4) & 3
    room = total - MIN_PACKET - ext
    if be(data, 38, 2) != total - IPV4 or room < 0 or pad > room:
        return EXCEPTION, MALFORMED, None
    packet = frame[ETH:ETH + total]
    if masked_icrc(packet) != int.from_bytes(packet[-ICRC:], "little"):
        return DROP_ICRC, 0, None
    qpn = be(data, 47, 3)
    if qpn == 0:
        return EXCEPTION, QP0, None
    if qpn == 1:
        return EXCEPTION, QP1, None
    if data[43] & 0x0F or not pkey_match(be(data, 44, 2), local_pkey):
        return EXCEPTION, BAD_BTH, None
    if opcode > 0x12:
        return EXCEPTION, BAD_OPCODE, None
    allocated, state, gen = table.get(qpn, (0, RST, 0)) if qpn < num_qp else (0, RST, 0)
    if not allocated:
        return EXCEPTION, UNKNOWN_QP, None
    start = BASE + ext
    fields = {
        "opcode": opcode,
        "qpn": qpn,
        "gen": gen,
        "psn": be(data, 51, 3),
        "ack_req": data[50] >> 7,
        "va": be(data, 54, 8) if opcode in RETH_OPCODES else 0,
        "rkey": be(data, 62, 4) if opcode in RETH_OPCODES else 0,
        "rlen": be(data, 66, 4) if opcode in RETH_OPCODES else 0,
        "syndrome": data[54] if opcode in AETH_OPCODES else 0,
        "msn": be(data, 55, 3) if opcode in AETH_OPCODES else 0,
        "length": room - pad,
        "start": start,
    }
    if opcode <= 0x0C:
        outcome = RESPONDER if state in (RTR, RTS, SQD) else DROP_STATE
    else:
        outcome = TRACKER if state in (RTS, SQD) else DROP_STATE
    return outcome, 0, fields if outcome in (RESPONDER, TRACKER) else None


class Builder:
    """Build frames addressed to one engine."""

    def __init__(self, rng, local_ip, local_pkey):
        self.rng = rng
        self.local_ip = local_ip
        self.local_pkey = local_pkey

    def ip_text(self, value):
        return ".".join(str((value >> shift) & 0xFF) for shift in (24, 16, 8, 0))

    def mac(self):
        return ":".join(f"{self.rng.getrandbits(8):02x}" for _ in range(6))

    def matching_pkey(self):
        low = self.local_pkey & 0x7FFF
        return low | 0x8000 if not self.local_pkey & 0x8000 else low | (self.rng.getrandbits(1) << 15)

    def ext_bytes(self, opcode):
        rng = self.rng
        count = EXT_BYTES.get(opcode, 0)
        if opcode in RETH_OPCODES:
            data = rng.getrandbits(64).to_bytes(8, "big") + rng.getrandbits(32).to_bytes(4, "big")
            data += rng.getrandbits(32).to_bytes(4, "big")
            return data + bytes(rng.getrandbits(8) for _ in range(count - 16))
        return bytes(rng.getrandbits(8) for _ in range(count))

    def roce(self, opcode, qpn, payload_bytes, **options):
        """One RoCEv2 frame; options override header fields or break the frame."""
        rng = self.rng
        payload = bytes(rng.getrandbits(8) for _ in range(payload_bytes))
        pad = (-payload_bytes) % 4
        bth = BTH(
            opcode=opcode,
            solicited=rng.getrandbits(1),
            migreq=1,
            padcount=options.get("padcount", pad),
            version=options.get("version", 0),
            pkey=options.get("pkey", self.matching_pkey()),
            fecn=rng.getrandbits(1),
            becn=rng.getrandbits(1),
            resv6=rng.getrandbits(6),
            dqpn=qpn,
            ackreq=rng.getrandbits(1),
            resv7=rng.getrandbits(7),
            psn=rng.getrandbits(24),
        )
        ext = options.get("ext", self.ext_bytes(opcode))
        body = ext + payload + bytes(pad)
        ip_fields = {
            "src": self.ip_text(rng.getrandbits(32)),
            "dst": self.ip_text(options.get("dst", self.local_ip)),
            "id": rng.getrandbits(16),
            "flags": options.get("flags", rng.choice([0, 2])),
            "frag": options.get("frag", 0),
            "ttl": rng.getrandbits(8),
            "tos": rng.getrandbits(8),
            "proto": 17,
        }
        if "ihl" in options:
            ip_fields["ihl"] = options["ihl"]
            ip_fields["options"] = options["ip_options"]
        if "ip_len" in options:
            ip_fields["len"] = options["ip_len"]
        udp_fields = {"sport": rng.getrandbits(16), "dport": options.get("dport", ROCE_PORT)}
        if "udp_len" in options:
            udp_fields["len"] = options["udp_len"]
        packet = (Ether(dst=self.mac(), src=self.mac(), type=0x0800) / IP(**ip_fields) /
                  UDP(**udp_fields) / bth / Raw(body))
        frame = bytearray(raw(packet))
        if "chksum_xor" in options:
            frame[24] ^= options["chksum_xor"]
        if options.get("bad_icrc"):
            end = ETH + be(frame, 16, 2)
            frame[end - 1 - rng.randrange(ICRC)] ^= 1 << rng.randrange(8)
        if options.get("bad_payload") and payload_bytes:
            frame[BASE + len(ext) + rng.randrange(payload_bytes)] ^= 1 << rng.randrange(8)
        if len(frame) < 60:
            frame += bytes(60 - len(frame))
        frame += options.get("trailer", b"")
        if "cut" in options:
            frame = frame[:options["cut"]]
        return bytes(frame)

    def other(self, kind, length):
        """A frame that is not RoCEv2 over IPv4, padded with random bytes to length."""
        rng = self.rng
        if kind == "ipv6":
            packet = Ether(dst=self.mac(), src=self.mac()) / IPv6() / UDP(dport=ROCE_PORT)
        elif kind == "arp":
            packet = Ether(dst=self.mac(), src=self.mac()) / ARP()
        elif kind == "vlan":
            packet = (Ether(dst=self.mac(), src=self.mac()) / Dot1Q(vlan=5) /
                      IP(dst=self.ip_text(self.local_ip)) / UDP(dport=ROCE_PORT))
        elif kind == "tcp":
            packet = Ether(dst=self.mac(), src=self.mac()) / IP(dst=self.ip_text(self.local_ip)) / TCP()
        elif kind == "udp":
            packet = (Ether(dst=self.mac(), src=self.mac()) / IP(dst=self.ip_text(self.local_ip)) /
                      UDP(dport=53))
        else:
            raise ValueError(kind)
        frame = raw(packet)
        if kind in ("tcp", "udp") and length > len(frame):
            # keep the IPv4 lengths right so only the protocol or port decides
            payload = bytes(rng.getrandbits(8) for _ in range(length - len(frame)))
            packet = packet / Raw(payload)
            frame = raw(packet)
        frame += bytes(rng.getrandbits(8) for _ in range(max(0, length - len(frame))))
        return frame[:max(length, 1)] if length < len(frame) else frame


class Generator:
    def __init__(self, seed, num_qp):
        self.rng = random.Random(seed * 7919 + num_qp)
        self.num_qp = num_qp
        rng = self.rng
        self.local_ip = 0x0A000000 | rng.getrandbits(24)
        self.local_pkey = 0x7ABC if num_qp > 64 else 0xFFFF
        self.builder = Builder(rng, self.local_ip, self.local_pkey)
        self.table = {}
        states = [RST, INIT, RTR, RTS, SQD, SQE, ERR]
        for qpn in range(2, min(num_qp, 60)):
            if qpn % 9 == 8:
                continue
            self.table[qpn] = (1, states[qpn % len(states)], rng.getrandbits(8))
        self.table[num_qp - 1] = (1, RTS, rng.getrandbits(8))
        self.records = []

    def qps_in(self, wanted):
        return [qpn for qpn, (_, state, _) in self.table.items() if state in wanted]

    def add(self, frame, set_number, tuser=0):
        outcome, reason, fields = classify(frame, tuser, self.table, self.num_qp, self.local_ip,
                                           self.local_pkey)
        self.records.append((frame, tuser, set_number, outcome, reason, fields))
        return outcome

    def random_payload(self, opcode, large=False):
        rng = self.rng
        if opcode in NO_PAYLOAD:
            return 0
        if large:
            return 4096
        return rng.choice([0, 1, 2, 3, 4, 6, 7, 8, 10, 31, 64, 65, 100, 250, 256, 1000,
                           rng.randrange(1, 1500), rng.randrange(1, 4096)])

    def good_frame(self, set_number):
        """A valid frame for a QP in any state, or for an unknown QP."""
        rng = self.rng
        opcode = rng.choice(REQUESTS + RESPONSES + [0x03, 0x05, 0x09, 0x0B, 0x12])
        choice = rng.random()
        if choice < 0.85:
            qpn = rng.choice(list(self.table))
        elif choice < 0.92:
            qpn = rng.choice([qpn for qpn in range(2, min(self.num_qp, 60)) if qpn not in self.table])
        else:
            qpn = rng.choice([self.num_qp, 4095, 0xFFFFFF, rng.randrange(self.num_qp, 1 << 24)])
        payload = self.random_payload(opcode)
        trailer = b""
        if rng.random() < 0.05:
            trailer = bytes(rng.getrandbits(8) for _ in range(rng.randrange(1, 150)))
        frame = self.builder.roce(opcode, qpn, payload, trailer=trailer)
        if len(frame) > LARGEST:
            frame = self.builder.roce(opcode, qpn, 100)
        self.add(frame, set_number)

    def bad_frame(self, set_number):
        """A frame that breaks one rule."""
        rng = self.rng
        builder = self.builder
        qpn = rng.choice(self.qps_in((RTR, RTS, SQD)))
        opcode = rng.choice(REQUESTS + RESPONSES)
        payload = self.random_payload(opcode)
        kind = rng.randrange(26)
        if kind >= 24:
            self.double_fault(set_number, qpn, opcode, payload)
        elif kind == 0:
            self.add(builder.roce(opcode, qpn, payload), set_number, tuser=1)
        elif kind == 1:
            self.add(builder.roce(0x06, qpn, 4096, trailer=bytes(rng.randrange(60, 300))),
                     set_number)
        elif kind == 2:
            self.add(builder.other(rng.choice(["ipv6", "arp", "vlan"]), rng.randrange(1, 400)),
                     set_number)
        elif kind == 3:
            self.add(bytes(rng.getrandbits(8) for _ in range(rng.randrange(1, 14))), set_number)
        elif kind == 4:
            self.add(builder.roce(opcode, qpn, payload, ihl=6, ip_options=b"\x01\x01\x01\x01"),
                     set_number)
        elif kind == 5:
            self.add(builder.roce(opcode, qpn, payload, flags=1), set_number)
        elif kind == 6:
            self.add(builder.roce(opcode, qpn, payload, frag=rng.randrange(1, 100)), set_number)
        elif kind == 7:
            frame = builder.roce(opcode, qpn, payload)
            self.add(frame[:rng.randrange(14, min(len(frame) - 4, 100))], set_number)
        elif kind == 8:
            self.add(builder.roce(opcode, qpn, payload, ip_len=rng.randrange(0, 20)), set_number)
        elif kind == 9:
            self.add(builder.roce(opcode, qpn, payload, chksum_xor=1 << rng.randrange(8)),
                     set_number)
        elif kind == 10:
            self.add(builder.other(rng.choice(["tcp", "udp"]), rng.randrange(40, 300)), set_number)
        elif kind == 11:
            self.add(builder.roce(opcode, qpn, payload, dst=rng.getrandbits(32)), set_number)
        elif kind == 12:
            self.add(builder.roce(opcode, qpn, payload, udp_len=rng.randrange(0, 600)), set_number)
        elif kind == 13:
            self.add(builder.roce(0x0C, qpn, 0, ext=bytes(rng.randrange(0, 12))), set_number)
        elif kind == 14:
            self.add(builder.roce(0x04, qpn, rng.randrange(0, 3), padcount=3, ext=b""),
                     set_number)
        elif kind == 15:
            self.add(builder.roce(opcode, qpn, payload, bad_icrc=True), set_number)
        elif kind == 16:
            self.add(builder.roce(opcode, qpn, max(payload, 1), bad_payload=True), set_number)
        elif kind == 17:
            self.add(builder.roce(opcode, rng.choice([0, 1]), payload), set_number)
        elif kind == 18:
            self.add(builder.roce(opcode, qpn, payload, version=rng.randrange(1, 16)), set_number)
        elif kind == 19:
            pkey = (self.local_pkey ^ (1 << rng.randrange(15))) | 0x8000
            self.add(builder.roce(opcode, qpn, payload, pkey=pkey), set_number)
        elif kind == 20:
            self.add(builder.roce(opcode, qpn, payload, pkey=self.local_pkey & 0x7FFF), set_number)
        elif kind == 21:
            self.add(builder.roce(rng.choice([0x13, 0x14, 0x24, 0x64, 0x81, 0xFF]), qpn, payload),
                     set_number)
        elif kind == 22:
            self.add(builder.roce(opcode, rng.choice([0, 1]), payload, bad_icrc=True), set_number)
        else:
            self.add(builder.roce(opcode, qpn, payload, trailer=bytes(rng.randrange(64, 200))),
                     set_number)

    def double_fault(self, set_number, qpn, opcode, payload):
        """A frame that breaks two rules, so only the rule order decides."""
        rng = self.rng
        builder = self.builder
        flip = 1 << rng.randrange(8)
        kind = rng.randrange(15)
        if kind == 0:
            frame = builder.roce(opcode, qpn, payload, chksum_xor=flip, dport=53)
        elif kind == 1:
            frame = builder.roce(opcode, qpn, payload, chksum_xor=flip, dst=rng.getrandbits(32))
        elif kind == 2:
            frame = builder.roce(opcode, qpn, payload, chksum_xor=flip, udp_len=rng.randrange(600))
        elif kind == 3:
            frame = builder.roce(opcode, qpn, payload, chksum_xor=flip, flags=1)
        elif kind == 4:
            frame = builder.roce(opcode, qpn, payload, chksum_xor=flip)
            frame = frame[:rng.randrange(14, min(len(frame) - 4, 100))]
        elif kind == 5:
            frame = builder.roce(opcode, qpn, payload, dport=53, dst=rng.getrandbits(32))
        elif kind == 6:
            frame = builder.roce(opcode, qpn, payload, dst=rng.getrandbits(32),
                                 udp_len=rng.randrange(600))
        elif kind == 7:
            frame = builder.roce(opcode, qpn, payload, udp_len=rng.randrange(600), bad_icrc=True)
        elif kind == 8:
            frame = builder.roce(opcode, qpn, payload, dst=rng.getrandbits(32), bad_icrc=True)
        elif kind == 9:
            frame = builder.roce(opcode, rng.choice([0, 1]), payload, version=1)
        elif kind == 10:
            frame = builder.roce(0x64, rng.choice([0, 1]), payload)
        elif kind == 11:
            frame = builder.roce(0x13, qpn, payload, version=2)
        elif kind == 12:
            frame = builder.roce(0x24, rng.choice([9999, self.num_qp + 1, 44]), payload)
        elif kind == 13:
            frame = builder.roce(opcode, rng.choice(self.qps_in((RST, INIT, ERR))), payload,
                                 bad_icrc=True)
        else:
            frame = builder.other("ipv6", rng.randrange(LARGEST + 1, LARGEST + 400))
        self.add(frame, set_number, tuser=int(rng.random() < 0.1))

    def minimum_frame(self, set_number):
        rng = self.rng
        if rng.random() < 0.5:
            frame = self.builder.roce(0x11, rng.choice(self.qps_in((RTS, SQD))), 0)
        else:
            frame = self.builder.roce(0x04, rng.choice(self.qps_in((RTR, RTS, SQD))),
                                      rng.randrange(0, 5))
        outcome = self.add(frame, set_number)
        if len(frame) > BEAT or outcome not in (RESPONDER, TRACKER):
            raise RuntimeError("a minimum frame is not one beat or is not taken")

    def largest_exception(self, set_number):
        rng = self.rng
        if rng.random() < 0.5:
            frame = self.builder.other(rng.choice(["ipv6", "arp"]), LARGEST)
        else:
            payload = LARGEST - BASE - ICRC - 6
            frame = self.builder.roce(0x04, 1, payload, trailer=bytes(6))
        outcome = self.add(frame, set_number)
        if len(frame) != LARGEST or outcome != EXCEPTION:
            raise RuntimeError(f"largest exception frame is {len(frame)} bytes, outcome {outcome}")

    def generate(self):
        rng = self.rng
        for _ in range(2400):
            if rng.random() < 0.45:
                self.good_frame(SET_MIX)
            else:
                self.bad_frame(SET_MIX)
        for _ in range(600):
            self.minimum_frame(SET_MIN)
        for _ in range(6):
            self.largest_exception(SET_EXC_MAX)
        for _ in range(24):
            self.add(self.builder.other("ipv6", rng.randrange(1, 10) * BEAT - rng.randrange(40)),
                     SET_EXC_FILL)
        for _ in range(40):
            qpn = rng.choice(self.qps_in((RTR, RTS, SQD)))
            self.add(self.builder.roce(rng.choice([0x06, 0x00, 0x01]), qpn, 4096), SET_BIG)
        for _ in range(60):
            if rng.random() < 0.5:
                qpn = rng.choice(self.qps_in((RTR, RTS, SQD)))
                self.add(self.builder.roce(rng.choice([0x0A, 0x04, 0x0C]), qpn,
                                           rng.randrange(1, 200)), SET_LATENCY)
            else:
                qpn = rng.choice(self.qps_in((RTS, SQD)))
                self.add(self.builder.roce(rng.choice([0x11, 0x10]), qpn, 0), SET_LATENCY)
        for _ in range(300):
            if rng.random() < 0.6:
                self.good_frame(SET_RESET)
            else:
                self.bad_frame(SET_RESET)

    def write(self, path):
        with path.open("w") as out:
            out.write(f"{self.num_qp} {self.local_ip:08x} {self.local_pkey:04x}\n")
            out.write(f"{len(self.table)}\n")
            for qpn, (allocated, state, gen) in sorted(self.table.items()):
                out.write(f"{qpn} {allocated} {state} {gen}\n")
            out.write(f"{len(self.records)}\n")
            for frame, tuser, set_number, outcome, reason, fields in self.records:
                f = fields or {}
                out.write(
                    f"{len(frame)} {tuser} {set_number} {outcome} {reason} "
                    f"{f.get('opcode', 0):02x} {f.get('qpn', 0):06x} {f.get('gen', 0):02x} "
                    f"{f.get('psn', 0):06x} {f.get('ack_req', 0)} {f.get('va', 0):016x} "
                    f"{f.get('rkey', 0):08x} {f.get('rlen', 0):08x} {f.get('syndrome', 0):02x} "
                    f"{f.get('msn', 0):06x} {f.get('length', 0)} {f.get('start', 0)}\n")
                for start in range(0, len(frame), BEAT):
                    beat = frame[start:start + BEAT].ljust(BEAT, b"\x00")
                    out.write(beat[::-1].hex() + "\n")

    def summary(self):
        counts = {}
        for record in self.records:
            key = OUTCOME_NAMES[record[3]]
            counts[key] = counts.get(key, 0) + 1
        reasons = {}
        for record in self.records:
            if record[3] == EXCEPTION:
                reasons[record[4]] = reasons.get(record[4], 0) + 1
        return counts, reasons


def main():
    root = Path(__file__).resolve().parents[3]
    parser = argparse.ArgumentParser(description="Write receive path test frames built by scapy.")
    parser.add_argument("--output-dir", type=Path, default=root / "build" / "rx")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--num-qp", type=int, nargs="+", default=[1024, 64])
    args = parser.parse_args()
    args.output_dir.mkdir(parents=True, exist_ok=True)
    for num_qp in args.num_qp:
        generator = Generator(args.seed, num_qp)
        generator.generate()
        counts, reasons = generator.summary()
        path = args.output_dir / f"frames_{num_qp}.hex"
        generator.write(path)
        print(f"model: NUM_QP {num_qp}: {len(generator.records)} frames to {path}")
        print(f"model: outcomes {counts}")
        print(f"model: exception reasons {dict(sorted(reasons.items()))}")
        missing = [name for name in OUTCOME_NAMES if name not in counts]
        missing_reasons = [code for code in range(1, 11) if code not in reasons]
        if missing or missing_reasons:
            print(f"model: FAIL, no frame for outcomes {missing} or reasons {missing_reasons}")
            return 1
    print("model: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
