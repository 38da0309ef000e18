#!/usr/bin/env python3
"""Transmit builder testbench: stimulus, expected frames from scapy, and the frame check."""

import argparse
import json
import random
import sys
from pathlib import Path

from scapy.compat import raw
from scapy.contrib.roce import BTH
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Ether
from scapy.packet import Raw

BEAT = 64
NUM_QP = 1024
BASE_HEADER = 54
RETH_BYTES = 16
AETH_BYTES = 4
MIN_FRAME = 60
MAX_PAYLOAD = 4096
INLINE_MAX = 64
ROCE_PORT = 4791
IPV4_CHECKSUM = 24
CLEAN_FRAMES = 64
RAISE_MAX = 7
THRESHOLD_MAX = 127
STALL_CYCLES = 400

PORT_ACK, PORT_RETX, PORT_REQ, PORT_RSP = range(4)

# Context broadcast kinds and QP states, as in the interface specification
CFG_ROW_RESET, CFG_ATTR, CFG_STATE = range(3)
QPS_RST, QPS_RTS, QPS_ERR = 0, 3, 6
PORT_NAMES = ["ack", "retx", "req", "rsp"]

SEND_FIRST, SEND_MIDDLE, SEND_LAST, SEND_ONLY = 0x00, 0x01, 0x02, 0x04
WRITE_FIRST, WRITE_MIDDLE, WRITE_LAST, WRITE_ONLY = 0x06, 0x07, 0x08, 0x0A
READ_REQUEST = 0x0C
READ_FIRST, READ_MIDDLE, READ_LAST, READ_ONLY = 0x0D, 0x0E, 0x0F, 0x10
ACKNOWLEDGE = 0x11
RETH_OPCODES = {WRITE_FIRST, WRITE_ONLY, READ_REQUEST}
AETH_OPCODES = {READ_FIRST, READ_LAST, READ_ONLY, ACKNOWLEDGE}
PAYLOAD_REQUESTS = [SEND_FIRST, SEND_MIDDLE, SEND_LAST, SEND_ONLY,
                    WRITE_FIRST, WRITE_MIDDLE, WRITE_LAST, WRITE_ONLY]
RESPONSES = [READ_FIRST, READ_MIDDLE, READ_LAST, READ_ONLY]

# Targets from the interface specification, section "Performance"
LATENCY_TARGET = 6
SMALL_PAIR_CYCLES = 4
LARGE_BEATS_PER_CYCLE = 1.0

# Slack of the retransmit priority check: release to first beat through the skid, one frame in
# progress and the pipeline
RETX_RELEASE_CYCLES = 14


def mac_text(value):
    return ":".join(f"{(value >> (8 * (5 - index))) & 0xFF:02x}" for index in range(6))


def ip_text(value):
    return ".".join(str((value >> (8 * (3 - index))) & 0xFF) for index in range(4))


def header_bytes(opcode):
    if opcode in RETH_OPCODES:
        return BASE_HEADER + RETH_BYTES
    if opcode in AETH_OPCODES:
        return BASE_HEADER + AETH_BYTES
    return BASE_HEADER


def placement(desc):
    """Source beats, beat shift q and first-beat need of a descriptor's payload."""
    host = desc["plen"] > 0 and not desc["inline"] and desc["port"] != PORT_ACK
    header = header_bytes(desc["opcode"])
    offset = desc["offset"] if host else 0
    if host:
        beats = (offset + desc["plen"] + BEAT - 1) // BEAT
    else:
        beats = 1 if desc["plen"] > 0 and desc["inline"] else 0
    distance = header - offset
    shift = -1 if distance < 0 else (1 if distance >= BEAT else 0)
    first_need = 2 if (host and shift < 0 and beats >= 2) else 1
    return host, beats, shift, first_need


class Setup:
    """Global configuration and the TX header table."""

    def __init__(self, rng):
        self.local_mac = 0x020000000000 | rng.getrandbits(24)
        self.local_ip = (10 << 24) | rng.getrandbits(24)
        self.pkey = rng.choice([0xFFFF, 0x8000 | rng.getrandbits(15)])
        self.ttl = rng.randrange(1, 256)
        self.tos = rng.getrandbits(8)
        self.table = {}
        for qpn in range(2, NUM_QP):
            self.table[qpn] = {
                "dmac": rng.getrandbits(48) & ~(1 << 40),
                "dip": rng.getrandbits(32),
                "sport": rng.getrandbits(16),
                "dqpn": rng.getrandbits(24),
            }

    def frame(self, desc):
        """Expected frame bytes, built with scapy."""
        row = self.table[desc["qpn"]]
        opcode = desc["opcode"]
        if opcode in RETH_OPCODES:
            ext = (desc["va"].to_bytes(8, "big") + desc["rkey"].to_bytes(4, "big")
                   + desc["rlen"].to_bytes(4, "big"))
        elif opcode in AETH_OPCODES:
            ext = bytes([desc["syndrome"]]) + desc["msn"].to_bytes(3, "big")
        else:
            ext = b""
        payload = payload_bytes(desc)
        pad = (-len(payload)) % 4
        packet = (
            Ether(dst=mac_text(row["dmac"]), src=mac_text(self.local_mac), type=0x0800)
            / IP(version=4, ihl=5, tos=self.tos, id=0, flags="DF", frag=0, ttl=self.ttl,
                 proto=17, src=ip_text(self.local_ip), dst=ip_text(row["dip"]))
            / UDP(sport=row["sport"], dport=ROCE_PORT, chksum=0)
            / BTH(opcode=opcode, solicited=0, migreq=1, padcount=pad, version=0,
                  pkey=self.pkey, fecn=0, becn=0, resv6=0, dqpn=row["dqpn"],
                  ackreq=desc["ack_req"], resv7=0, psn=desc["psn"])
        )
        body = ext + payload + bytes(pad)
        if body:
            packet = packet / Raw(body)
        frame = raw(packet)
        expected_length = header_bytes(opcode) + len(payload) + pad + 4
        if len(frame) != expected_length:
            raise RuntimeError(f"scapy built {len(frame)} bytes, expected {expected_length}")
        return frame.ljust(MIN_FRAME, b"\x00")


def fault_beat_of(error_beat, shift):
    """Output beat that an error in source beat error_beat aborts.

    A payload that starts before its header ends has its first source beat taken before the
    first output beat, so an error there aborts output beat 0.
    """
    return max(error_beat + shift, 0)


def payload_bytes(desc):
    if desc["plen"] == 0 or desc["port"] == PORT_ACK:
        return b""
    data = b"".join(bytes.fromhex(beat) for beat in desc["beats"])
    if desc["inline"]:
        return data[:desc["plen"]]
    return data[desc["offset"]:desc["offset"] + desc["plen"]]


class Threshold:
    """Start threshold after underruns, as the builder must keep it."""

    def __init__(self):
        self.raise_level = 0
        self.clean = 0
        self.register = 8

    def value(self):
        if self.raise_level == 0:
            return self.register
        return min(max(self.register, 1) << self.raise_level, THRESHOLD_MAX)

    def need(self, desc):
        host, beats, _, first_need = placement(desc)
        if not host:
            return 0
        if self.raise_level and desc["port"] == PORT_RETX:
            need = beats
        else:
            need = min(self.value(), beats)
        return max(need, first_need)

    def underrun(self):
        self.raise_level = min(self.raise_level + 1, RAISE_MAX)
        self.clean = 0

    def clean_frame(self):
        if self.raise_level == 0:
            return
        self.clean += 1
        if self.clean == CLEAN_FRAMES:
            self.raise_level -= 1
            self.clean = 0


class Generator:
    """Builds the phases of the test."""

    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.setup = Setup(self.rng)
        self.events = []
        self.descs = []
        self.phases = []
        self.epoch = {qpn: 0 for qpn in range(NUM_QP)}
        self.psn = {}
        self.threshold = Threshold()
        self.ack_qpns = list(range(2, 40))
        self.next_qpn = 40

    # Stimulus pieces
    def phase(self, name, kind, tready=100, gap=0, arrive_max=0, start_beats=8, checks=None):
        self.events.append(("W",))
        self.threshold.register = start_beats
        self.phases.append({"name": name, "kind": kind, "tready": tready, "gap": gap,
                            "arrive_max": arrive_max, "start_beats": start_beats,
                            "checks": checks or {}})
        self.events.append(("P", len(self.phases) - 1, tready, gap, arrive_max, STALL_CYCLES,
                            start_beats))

    def fresh_qpn(self):
        qpn = self.next_qpn
        self.next_qpn += 1
        if self.next_qpn >= NUM_QP:
            self.next_qpn = 40
        return qpn

    def take_psn(self, qpn):
        key = (qpn, self.epoch[qpn])
        psn = self.psn.get(key, self.rng.getrandbits(24))
        self.psn[key] = (psn + 1 + self.rng.randrange(3)) & 0xFFFFFF
        return psn

    def update_epoch(self, qpn, row_reset=0):
        self.epoch[qpn] = (self.epoch[qpn] + 1) & 0xF
        self.events.append(("E", qpn, self.epoch[qpn], row_reset))

    def random_beats(self, count):
        return [self.rng.getrandbits(8 * BEAT).to_bytes(BEAT, "big").hex() for _ in range(count)]

    def add(self, desc, stale=False):
        desc.setdefault("epoch", 0)
        for key in ("gen", "job", "ack_req", "syndrome", "msn", "va", "rkey", "rlen", "plen",
                    "offset", "inline", "job_last", "hold", "marked"):
            desc.setdefault(key, 0)
        # Requests carry a generation for their error reports, drawn without the generator
        if desc["port"] in (PORT_REQ, PORT_RETX) and desc["gen"] == 0:
            desc["gen"] = (desc["qpn"] * 7 + 3) & 0xFF
        desc.setdefault("stall", 255)
        desc.setdefault("error_beat", 255)
        desc.setdefault("arrive", 0)
        desc["id"] = len(self.descs)
        desc["phase"] = len(self.phases) - 1
        host, beats, shift, _ = placement(desc)
        if desc["port"] == PORT_ACK:
            desc["beats"] = []
        elif desc["inline"] and desc["plen"] > 0:
            desc["beats"] = self.random_beats(1)
        else:
            desc["beats"] = self.random_beats(beats if host else 0)
        desc["host"] = host
        desc["shift"] = shift
        desc["drop"] = stale
        desc["silent"] = False
        desc["fault_beat"] = None
        if desc["error_beat"] != 255:
            desc["fault_beat"] = fault_beat_of(desc["error_beat"], shift)
        if desc["stall"] != 255:
            desc["stall_beat"] = desc["stall"] + shift
        desc["frame"] = self.setup.frame(desc).hex()
        self.descs.append(desc)
        self.events.append(("D", desc["id"]))
        return desc

    def ack(self, qpn=None):
        qpn = qpn if qpn is not None else self.rng.choice(self.ack_qpns)
        return self.add({"port": PORT_ACK, "qpn": qpn, "opcode": ACKNOWLEDGE,
                         "psn": self.rng.getrandbits(24), "syndrome": self.rng.getrandbits(8),
                         "msn": self.rng.getrandbits(24)})

    def request(self, port, qpn, opcode, plen, inline=False, offset=None, stale_epoch=False,
                ack_req=None, **extra):
        desc = {"port": port, "qpn": qpn, "opcode": opcode, "plen": plen, "inline": int(inline),
                "offset": self.rng.randrange(BEAT) if offset is None else offset,
                "ack_req": self.rng.getrandbits(1) if ack_req is None else ack_req}
        if stale_epoch:
            desc["epoch"] = (self.epoch[qpn] - 1 - self.rng.randrange(3)) & 0xF
            desc["psn"] = self.rng.getrandbits(24)
        else:
            desc["epoch"] = self.epoch[qpn]
            desc["psn"] = self.take_psn(qpn)
        if opcode in RETH_OPCODES:
            desc["va"] = self.rng.getrandbits(64)
            desc["rkey"] = self.rng.getrandbits(32)
            desc["rlen"] = self.rng.getrandbits(32)
        desc.update(extra)
        return self.add(desc, stale=stale_epoch)

    def response(self, qpn, opcode, plen, offset=None, **extra):
        desc = {"port": PORT_RSP, "qpn": qpn, "opcode": opcode, "plen": plen,
                "offset": self.rng.randrange(BEAT) if offset is None else offset,
                "psn": self.rng.getrandbits(24), "gen": self.rng.getrandbits(8),
                "job": self.rng.getrandbits(5), "job_last": self.rng.getrandbits(1),
                "syndrome": self.rng.getrandbits(8), "msn": self.rng.getrandbits(24)}
        desc.update(extra)
        return self.add(desc)

    def wait_idle(self):
        self.events.append(("W",))

    def wait_start(self):
        self.events.append(("V",))

    def wait_acks_taken(self):
        self.events.append(("Y",))

    def delay(self, cycles):
        self.events.append(("N", cycles))

    def release(self, desc):
        self.events.append(("R", desc["id"]))

    def reset(self, cycles):
        self.events.append(("Z", cycles))

    # Predict a frame run alone, updating the threshold model
    def predict_alone(self, desc):
        if desc["drop"]:
            return
        need = self.threshold.need(desc)
        outcome = "complete"
        stalled = desc["stall"] != 255 and need <= desc["stall"]
        if stalled and desc["stall"] <= desc["error_beat"]:
            # The underrun comes first, and the error beats arrive with the discarded rest
            outcome = "abort"
            self.threshold.underrun()
        elif desc["fault_beat"] is not None:
            outcome = "abort"
        elif stalled:
            outcome = "abort"
            self.threshold.underrun()
        elif desc["host"]:
            self.threshold.clean_frame()
        desc["expect"] = outcome

    # Phases
    def latency_phase(self):
        self.phase("latency", "latency")
        qpn = self.fresh_qpn()
        cases = [
            lambda: self.ack(),
            lambda: self.request(PORT_REQ, qpn, WRITE_ONLY, 64, inline=True),
            lambda: self.request(PORT_REQ, qpn, SEND_ONLY, 20, inline=True),
            lambda: self.request(PORT_REQ, qpn, SEND_ONLY, 0),
            lambda: self.request(PORT_REQ, qpn, READ_REQUEST, 0),
            lambda: self.request(PORT_RETX, self.fresh_qpn(), WRITE_ONLY, 48, inline=True),
            lambda: self.request(PORT_REQ, qpn, WRITE_ONLY, 256, offset=0, arrive=-10),
            lambda: self.response(self.fresh_qpn(), READ_ONLY, 1000, offset=8, arrive=-10),
            lambda: self.request(PORT_REQ, qpn, SEND_ONLY, 300, offset=60, arrive=-10),
        ]
        for make in cases:
            desc = make()
            desc["expect"] = "complete"
            desc["latency"] = True
            self.wait_idle()

    def rate_small_phase(self):
        self.phase("rate_small", "rate_small")
        qpn = self.fresh_qpn()
        for _ in range(100):
            self.ack()["expect"] = "complete"
            self.request(PORT_REQ, qpn, WRITE_ONLY, 64, inline=True)["expect"] = "complete"
        self.wait_idle()

    def rate_large_phase(self, name, offset, opcode, header_note):
        self.phase(name, "rate_large", checks={"offset": offset, "note": header_note})
        qpn = self.fresh_qpn()
        for index in range(30):
            if index % 3 == 2:
                desc = self.response(self.fresh_qpn(), READ_MIDDLE, MAX_PAYLOAD, offset=offset,
                                     arrive=-1)
            else:
                desc = self.request(PORT_REQ, qpn, opcode, MAX_PAYLOAD, offset=offset, arrive=-1)
            desc["expect"] = "complete"
        self.wait_idle()

    def order_phase(self):
        self.phase("order_ack_first", "order_ack_first")
        long_frame = self.response(self.fresh_qpn(), READ_MIDDLE, MAX_PAYLOAD, offset=0,
                                   arrive=-1)
        self.wait_start()
        request = self.request(PORT_REQ, self.fresh_qpn(), WRITE_ONLY, 40, inline=True)
        response = self.response(self.fresh_qpn(), READ_ONLY, 200, arrive=-1)
        retransmit = self.request(PORT_RETX, self.fresh_qpn(), SEND_ONLY, 300, arrive=-1)
        ack = self.ack()
        for desc in (long_frame, request, response, retransmit, ack):
            desc["expect"] = "complete"
        self.phases[-1]["checks"] = {
            "first": [long_frame["id"], ack["id"], retransmit["id"]],
            "rest": [request["id"], response["id"]]}

        self.phase("order_retx_rule", "order_retx_rule")
        held = self.request(PORT_RETX, self.fresh_qpn(), WRITE_ONLY, 1500, offset=3, hold=1)
        held["expect"] = "complete"
        qpn = self.fresh_qpn()
        self.response(self.fresh_qpn(), READ_ONLY, 700, arrive=-1)["expect"] = "complete"
        for _ in range(40):
            self.request(PORT_REQ, qpn, WRITE_ONLY, 64, inline=True)["expect"] = "complete"
        self.delay(40)
        self.release(held)
        self.wait_idle()
        self.phases[-1]["checks"] = {"held": held["id"]}

        self.phase("order_round_robin", "order_round_robin")
        qpn = self.fresh_qpn()
        for _ in range(12):
            self.response(self.fresh_qpn(), READ_MIDDLE, 200, arrive=-20)["expect"] = "complete"
        for _ in range(12):
            self.request(PORT_REQ, qpn, WRITE_ONLY, 64, inline=True,
                         arrive=-20)["expect"] = "complete"
        self.wait_idle()

    def underrun_phase(self):
        self.phase("underrun", "underrun", start_beats=8)
        qpn = self.fresh_qpn()
        retx_qpn = self.fresh_qpn()

        def run(desc):
            self.predict_alone(desc)
            self.wait_idle()

        # Abort at the register threshold, then wait with a raised one
        run(self.request(PORT_REQ, qpn, WRITE_MIDDLE, MAX_PAYLOAD, offset=0, stall=10))
        run(self.request(PORT_REQ, qpn, WRITE_MIDDLE, MAX_PAYLOAD, offset=5, stall=10))
        # A re-sent packet waits for its whole payload while raised
        run(self.request(PORT_RETX, retx_qpn, WRITE_MIDDLE, MAX_PAYLOAD, offset=0, stall=60))
        # Abort again past the doubled threshold
        run(self.request(PORT_REQ, qpn, SEND_MIDDLE, MAX_PAYLOAD, offset=60, stall=20))
        run(self.request(PORT_REQ, qpn, WRITE_FIRST, 3000, offset=2, stall=31))
        # An error beat aborts without raising
        run(self.request(PORT_REQ, qpn, WRITE_MIDDLE, 2000, offset=0, error_beat=7))
        # Step back after clean frames
        for index in range(2 * CLEAN_FRAMES + 2):
            desc = self.request(PORT_REQ, qpn, WRITE_MIDDLE, 120 + index, offset=index % 64)
            self.predict_alone(desc)
            if index % 16 == 15:
                self.wait_idle()
        self.wait_idle()
        run(self.request(PORT_REQ, qpn, WRITE_MIDDLE, MAX_PAYLOAD, offset=0, stall=9))
        run(self.request(PORT_RETX, retx_qpn, SEND_MIDDLE, 2500, offset=30, stall=20))
        run(self.request(PORT_REQ, qpn, WRITE_LAST, 1800, offset=0, stall=14))
        for index in range(CLEAN_FRAMES + 2):
            self.predict_alone(self.request(PORT_REQ, qpn, SEND_MIDDLE, 70 + index))
        self.wait_idle()
        if self.threshold.raise_level != 0:
            raise RuntimeError("underrun phase must end with the register threshold")

        # A stale frame that underruns does not raise the threshold
        self.phase("stale_underrun", "underrun", start_beats=1)
        stale_qpn = self.fresh_qpn()
        self.update_epoch(stale_qpn)
        self.request(PORT_REQ, stale_qpn, WRITE_MIDDLE, 600, offset=0, stall=1, stale_epoch=True)
        self.wait_idle()
        run(self.request(PORT_REQ, qpn, WRITE_MIDDLE, 600, offset=0, stall=1))

    def rewind_phase(self):
        self.phase("rewind", "rewind")
        qpn = self.fresh_qpn()
        other = self.fresh_qpn()
        first_psn = self.psn.get((qpn, self.epoch[qpn]), 0x100)
        queued = []
        for index in range(4):
            desc = self.request(PORT_REQ, qpn, WRITE_MIDDLE, 700 + 100 * index, hold=1)
            desc["drop"] = True
            queued.append(desc)
        self.request(PORT_REQ, other, SEND_ONLY, 30, inline=True)["expect"] = "complete"
        self.update_epoch(qpn)
        self.psn[(qpn, self.epoch[qpn])] = (first_psn + 1) & 0xFFFFFF
        for index in range(3):
            self.request(PORT_RETX, qpn, WRITE_MIDDLE, 500, arrive=-1)["expect"] = "complete"
        for desc in queued:
            self.release(desc)
        self.wait_idle()

        # Stale descriptors of every kind after an update
        self.update_epoch(other)
        kinds = [(SEND_ONLY, 20, True), (SEND_ONLY, 0, False), (WRITE_ONLY, 5, False),
                 (WRITE_MIDDLE, 1000, False), (READ_REQUEST, 0, False), (SEND_ONLY, 4, False)]
        for opcode, plen, inline in kinds:
            for port in (PORT_REQ, PORT_RETX):
                self.request(port, other, opcode, plen, inline=inline, stale_epoch=True,
                             arrive=-1)
            self.request(PORT_REQ, other, opcode, plen, inline=inline,
                         arrive=-1)["expect"] = "complete"
        self.ack()["expect"] = "complete"
        self.wait_idle()

        # An update in the cycle a descriptor is taken and started straight from its port
        for inline, opcode, plen in ((True, SEND_ONLY, 16), (False, READ_REQUEST, 0)):
            qpn = self.fresh_qpn()
            stale_epoch = self.epoch[qpn]
            self.epoch[qpn] = (self.epoch[qpn] + 1) & 0xF
            self.events.append(("U", qpn, self.epoch[qpn], 0))
            self.epoch[qpn] = stale_epoch
            desc = self.request(PORT_REQ, qpn, opcode, plen, inline=inline)
            desc["drop"] = True
            self.epoch[qpn] = (stale_epoch + 1) & 0xF
            self.wait_idle()
            self.request(PORT_REQ, qpn, opcode, plen, inline=inline)["expect"] = "complete"
            self.wait_idle()

    def epoch_wrap_phase(self):
        """Two requests wait for held payload reads while the 4-bit epochs of their QPs move 16
        times and come round: a new request in the builder's queue and a retransmit at its port,
        which the scheduler's queue marks. Both must be dropped. Requests that the scheduler
        marked before handing them over are dropped in their current epoch, from the queue and
        straight from the port."""
        self.phase("epoch_wrap", "epoch_wrap")
        qpn = self.fresh_qpn()
        retx_qpn = self.fresh_qpn()
        held = [self.request(PORT_REQ, qpn, WRITE_MIDDLE, 700, hold=1),
                self.request(PORT_RETX, retx_qpn, WRITE_MIDDLE, 500, hold=1)]
        self.delay(20)
        start = (self.epoch[qpn], self.epoch[retx_qpn])
        for _ in range(16):
            self.update_epoch(qpn)
            self.update_epoch(retx_qpn)
        if (self.epoch[qpn], self.epoch[retx_qpn]) != start:
            raise RuntimeError("epoch wrap phase must bring both epochs round")
        for desc in held:
            desc["drop"] = True
            self.release(desc)
        self.request(PORT_REQ, qpn, WRITE_MIDDLE, 300, arrive=-1)["expect"] = "complete"
        self.request(PORT_RETX, retx_qpn, SEND_MIDDLE, 200, arrive=-1)["expect"] = "complete"
        self.wait_idle()

        kinds = [(PORT_REQ, SEND_ONLY, 20, True), (PORT_REQ, WRITE_MIDDLE, 900, False),
                 (PORT_REQ, READ_REQUEST, 0, False), (PORT_RETX, SEND_ONLY, 20, True),
                 (PORT_RETX, WRITE_MIDDLE, 900, False)]
        # Each port gets its own QP, because the stimulus keeps no order across the two ports
        for port, opcode, plen, inline in kinds:
            owner = qpn if port == PORT_REQ else retx_qpn
            desc = self.request(port, owner, opcode, plen, inline=inline, arrive=-1, marked=1)
            desc["drop"] = True
            self.request(port, owner, opcode, plen, inline=inline,
                         arrive=-1)["expect"] = "complete"
        self.wait_idle()
        self.phases[-1]["checks"] = {"held": [desc["id"] for desc in held]}

    def row_reset_phase(self):
        """Requests built before a row reset of their QP are dropped, and no read error in their
        payload is reported, because their WQEs are gone and the generation of a report could
        have come round. This covers a new request waiting in the builder's queue and a
        retransmit waiting at its port when the row reset's update comes, requests that the
        scheduler marked before handing them over (one with a current epoch), a request offered
        in the cycle of the update, and the discarded rest of a request frame cut by an underrun
        with the update before or after the cut. Every one has error beats in its payload."""
        self.phase("row_reset", "row_reset")
        qpn = self.fresh_qpn()
        retx_qpn = self.fresh_qpn()
        held = [self.request(PORT_REQ, qpn, WRITE_MIDDLE, 700, hold=1, error_beat=3),
                self.request(PORT_RETX, retx_qpn, WRITE_MIDDLE, 500, hold=1, error_beat=0)]
        self.delay(20)
        self.update_epoch(qpn, row_reset=1)
        self.update_epoch(retx_qpn, row_reset=1)
        for desc in held:
            desc["drop"] = True
            desc["silent"] = True
            self.release(desc)
        self.wait_idle()

        # Marks set by the scheduler's queues: 3 for stale and reset, 2 for reset alone
        for port, marked in ((PORT_REQ, 3), (PORT_RETX, 3), (PORT_REQ, 2), (PORT_RETX, 2)):
            owner = qpn if port == PORT_REQ else retx_qpn
            desc = self.request(port, owner, WRITE_MIDDLE, 900, arrive=-1, marked=marked,
                                error_beat=2)
            desc["drop"] = True
            desc["silent"] = True
            self.request(port, owner, WRITE_MIDDLE, 300, arrive=-1)["expect"] = "complete"
        self.wait_idle()

        # A row reset's update in the cycle a request is first offered
        for port in (PORT_REQ, PORT_RETX):
            owner = self.fresh_qpn()
            old = self.epoch[owner]
            self.events.append(("U", owner, (old + 1) & 0xF, 1))
            desc = self.request(port, owner, WRITE_MIDDLE, 600, arrive=-1, error_beat=1)
            desc["drop"] = True
            desc["silent"] = True
            self.epoch[owner] = (old + 1) & 0xF
            self.wait_idle()

        # A frame cut by an underrun, with the row reset's update while it runs or after the
        # cut, and error beats in the rest that arrives 400 cycles later
        for port in (PORT_REQ, PORT_RETX, PORT_RSP):
            for stall, wait in ((30, 5), (10, 30)):
                owner = self.fresh_qpn()
                if port == PORT_RSP:
                    desc = self.response(owner, READ_MIDDLE, MAX_PAYLOAD, offset=0, stall=stall,
                                         error_beat=stall + 10, job_last=1)
                else:
                    desc = self.request(port, owner, WRITE_MIDDLE, MAX_PAYLOAD, offset=0,
                                        stall=stall, error_beat=stall + 10)
                self.predict_alone(desc)
                desc["silent"] = True
                self.wait_start()
                self.delay(wait)
                self.update_epoch(owner, row_reset=1)
                self.wait_idle()
                self.step_back()
        self.phases[-1]["checks"] = {"held": [desc["id"] for desc in held]}

    def random_phase(self, name, count, tready, gap, arrive_max, start_beats, stale_share,
                     fault_share):
        self.phase(name, "random", tready=tready, gap=gap, arrive_max=arrive_max,
                   start_beats=start_beats)
        qpns = [self.fresh_qpn() for _ in range(12)]
        for qpn in qpns[:4]:
            self.update_epoch(qpn)
        request_port = {qpn: self.rng.choice([PORT_REQ, PORT_RETX]) for qpn in qpns}
        for _ in range(count):
            choice = self.rng.random()
            if choice < 0.2:
                self.ack()
                continue
            extra = {"arrive": self.rng.choice([-1, 0, self.rng.randrange(arrive_max + 1)])}
            plen = self.rng.choice([0, self.rng.randrange(1, 65), self.rng.randrange(65, 600),
                                    self.rng.randrange(600, MAX_PAYLOAD + 1), MAX_PAYLOAD])
            if choice < 0.45:
                desc = self.response(self.rng.choice(qpns), self.rng.choice(RESPONSES), plen,
                                     **extra)
            else:
                qpn = self.rng.choice(qpns)
                stale = self.epoch[qpn] > 0 and self.rng.random() < stale_share
                port = request_port[qpn]
                if stale:
                    port = self.rng.choice([PORT_REQ, PORT_RETX])
                if self.rng.random() < 0.1:
                    desc = self.request(port, qpn, READ_REQUEST, 0, stale_epoch=stale, **extra)
                else:
                    opcode = self.rng.choice(PAYLOAD_REQUESTS)
                    inline = plen <= INLINE_MAX and self.rng.random() < 0.5
                    desc = self.request(port, qpn, opcode, plen, inline=inline,
                                        stale_epoch=stale, **extra)
            host, beats, _, _ = placement(desc)
            if host and not desc["drop"] and self.rng.random() < fault_share and beats > 3:
                if self.rng.random() < 0.5:
                    self.inject(desc, "stall", self.rng.randrange(2, beats))
                else:
                    self.inject(desc, "error_beat", self.rng.randrange(2, beats))
        self.wait_idle()

    def inject(self, desc, key, beat):
        desc[key] = beat
        if key == "error_beat":
            desc["fault_beat"] = fault_beat_of(beat, desc["shift"])
        else:
            desc["stall_beat"] = beat + desc["shift"]

    def reset_phase(self):
        self.phase("reset", "reset", tready=90, gap=20, arrive_max=50)
        qpn = self.fresh_qpn()
        for _ in range(40):
            self.ack()
            self.request(PORT_REQ, qpn, SEND_MIDDLE, self.rng.randrange(1, 3000), arrive=-1)
            self.response(self.fresh_qpn(), READ_MIDDLE, self.rng.randrange(1, 3000), arrive=-1)
        self.reset(300)
        self.phase("after_reset", "after_reset")
        self.epoch = {qpn: 0 for qpn in range(NUM_QP)}
        self.psn = {}
        self.threshold = Threshold()
        self.ack()["expect"] = "complete"
        self.request(PORT_REQ, self.fresh_qpn(), WRITE_ONLY, 64, inline=True)["expect"] = \
            "complete"
        self.request(PORT_RETX, self.fresh_qpn(), WRITE_MIDDLE, 900, arrive=-1)["expect"] = \
            "complete"
        self.response(self.fresh_qpn(), READ_LAST, 333, arrive=-1)["expect"] = "complete"
        self.wait_idle()

    def read_error_phase(self):
        self.phase("read_errors", "read_errors")

        def run(desc):
            self.predict_alone(desc)
            self.wait_idle()

        # Error beats of read responses: in mid-frame, in the beats taken before the header
        # ends, and in the last beat
        run(self.response(self.fresh_qpn(), READ_MIDDLE, 2000, offset=0, error_beat=5,
                          job_last=0))
        run(self.response(self.fresh_qpn(), READ_ONLY, 300, offset=60, error_beat=0, job_last=1))
        run(self.response(self.fresh_qpn(), READ_FIRST, 1000, offset=61, error_beat=1,
                          job_last=0))
        run(self.response(self.fresh_qpn(), READ_LAST, 1000, offset=0, error_beat=15,
                          job_last=1))
        # A request with an error beat and a response cut by an underrun are not reported
        run(self.request(PORT_REQ, self.fresh_qpn(), WRITE_MIDDLE, 500, offset=62, error_beat=0))
        run(self.response(self.fresh_qpn(), READ_MIDDLE, MAX_PAYLOAD, offset=0, stall=10,
                          job_last=1))
        run(self.response(self.fresh_qpn(), READ_LAST, 700, job_last=1))

    def discard_error_phase(self):
        """Error beats that no frame takes: the discarded rest of a request or Read response
        cut by an underrun, and the payload of a stale request, each reported once, to the
        tracker or the read response engine. Every beat from the error beat on carries the
        error, so a frame cut by its own error beat, whose rest also carries errors, is reported
        once as well."""
        self.phase("discard_errors", "discard_errors", start_beats=8)

        def run(desc):
            self.predict_alone(desc)
            self.wait_idle()

        run(self.request(PORT_RETX, self.fresh_qpn(), SEND_MIDDLE, 2500, offset=30, stall=30,
                         error_beat=30))
        run(self.request(PORT_REQ, self.fresh_qpn(), WRITE_MIDDLE, MAX_PAYLOAD, offset=0,
                         stall=10, error_beat=20))
        run(self.request(PORT_REQ, self.fresh_qpn(), WRITE_FIRST, 3000, offset=2, stall=31,
                         error_beat=45))
        run(self.request(PORT_REQ, self.fresh_qpn(), WRITE_MIDDLE, 1500, offset=0, error_beat=4))
        for port, error_beat, offset in ((PORT_REQ, 0, 62), (PORT_RETX, 0, 0), (PORT_REQ, 3, 0),
                                         (PORT_RETX, 9, 17)):
            qpn = self.fresh_qpn()
            self.update_epoch(qpn)
            self.request(port, qpn, WRITE_MIDDLE, 900, offset=offset, stale_epoch=True,
                         error_beat=error_beat)
            self.wait_idle()
        run(self.request(PORT_REQ, self.fresh_qpn(), WRITE_MIDDLE, 700, offset=0))
        self.step_back()

        # Read responses cut by an underrun, with error beats in the discarded rest
        run(self.response(self.fresh_qpn(), READ_MIDDLE, MAX_PAYLOAD, offset=0, stall=12,
                          error_beat=20, job_last=1))
        run(self.response(self.fresh_qpn(), READ_LAST, 2000, offset=5, stall=20, error_beat=20,
                          job_last=1))
        run(self.response(self.fresh_qpn(), READ_ONLY, 900, offset=0, job_last=1))
        self.step_back()

    def step_back(self):
        """Clean frames until the start threshold is back at its register value."""
        while self.threshold.raise_level:
            for index in range(CLEAN_FRAMES):
                self.predict_alone(self.request(PORT_REQ, self.fresh_qpn(), SEND_MIDDLE,
                                                70 + index))
            self.wait_idle()

    def followers_phase(self):
        """QP A is rewound to PSN p. Packets p to h-1 and the new packet h that follows them go
        to the retransmit port and read through the retransmit client; QP B's new packet N
        comes after h on the request port. p's payload arrives 400 cycles late, so N passes the
        re-sent packets and must still carry its own payload."""
        self.phase("followers", "followers")
        qpn_a = self.fresh_qpn()
        qpn_b = self.fresh_qpn()
        self.update_epoch(qpn_a)
        resent = []
        for index in range(4):
            desc = self.request(PORT_RETX, qpn_a, WRITE_MIDDLE, 600 + 64 * index,
                                arrive=STALL_CYCLES if index == 0 else 0)
            desc["expect"] = "complete"
            resent.append(desc)
        self.delay(4)
        new = self.request(PORT_REQ, qpn_b, SEND_ONLY, 900)
        new["expect"] = "complete"
        self.phases[-1]["checks"] = {"resent": [desc["id"] for desc in resent], "new": new["id"]}
        self.wait_idle()

    def broadcast(self, qpn, kind, state, by_command=1):
        self.events.append(("S", qpn, kind, state, by_command))

    def fence_phase(self):
        """An error event's change into ERR for one QP, and then a command's change into ERR for
        another, arrive while a long frame of the second QP is on the MAC port, after the
        scheduler has moved that QP's send epoch on. The builder takes both at once and drops
        the QP's later descriptors. It reports the command's change only once the long frame
        has left, and the error event's change not at all. A change that keeps a QP live and a
        row reset are taken at once too."""
        self.phase("fence", "fence")
        qpn = self.fresh_qpn()
        live_qpn = self.fresh_qpn()
        other = self.fresh_qpn()
        event_qpn = self.fresh_qpn()
        first = self.request(PORT_REQ, qpn, WRITE_MIDDLE, MAX_PAYLOAD, offset=0, arrive=-1)
        first["expect"] = "complete"
        self.wait_start()
        self.delay(10)
        self.broadcast(event_qpn, CFG_STATE, QPS_ERR, by_command=0)
        self.delay(20)
        self.update_epoch(qpn)
        self.request(PORT_REQ, qpn, SEND_ONLY, 100, stale_epoch=True, arrive=-1)
        self.broadcast(qpn, CFG_STATE, QPS_ERR)
        self.broadcast(live_qpn, CFG_STATE, QPS_RTS)
        self.request(PORT_REQ, other, SEND_ONLY, 100, arrive=-1)["expect"] = "complete"
        self.broadcast(qpn, CFG_ROW_RESET, QPS_RST)
        self.phases[-1]["checks"] = {"qpn": qpn, "live": live_qpn, "first": first["id"]}
        self.wait_idle()

    def fence_ack_phase(self):
        """ACKs of a QP wait in the builder's queue behind a long frame of another QP while the
        MAC stalls, and a command's change into ERR for the QP arrives. The builder takes it at
        once and reports it only once every ACK it took before has left."""
        self.phase("fence_ack", "fence_ack", tready=25)
        qpn = self.fresh_qpn()
        other = self.fresh_qpn()
        long = self.request(PORT_REQ, other, WRITE_MIDDLE, MAX_PAYLOAD, offset=0, arrive=-1)
        long["expect"] = "complete"
        self.wait_start()
        acks = [self.ack(qpn) for _ in range(4)]
        self.wait_acks_taken()
        self.delay(2)
        self.broadcast(qpn, CFG_STATE, QPS_ERR)
        self.phases[-1]["checks"] = {"qpn": qpn, "acks": [desc["id"] for desc in acks]}
        self.wait_idle()

    def build(self):
        self.latency_phase()
        self.rate_small_phase()
        self.rate_large_phase("rate_large_aligned", 0, WRITE_MIDDLE, "54-byte header, offset 0")
        self.rate_large_phase("rate_large_reth", 3, WRITE_FIRST, "70-byte header, offset 3")
        self.rate_large_phase("rate_large_offset", 58, WRITE_MIDDLE,
                              "54-byte header, offset 58")
        self.order_phase()
        self.underrun_phase()
        self.rewind_phase()
        self.random_phase("random_busy", 400, 70, 30, 150, 8, 0.15, 0.15)
        self.random_phase("random_low_start", 300, 100, 10, 60, 1, 0.1, 0.1)
        self.random_phase("random_whole", 250, 35, 50, 250, 127, 0.1, 0.1)
        self.random_phase("random_zero_start", 200, 90, 0, 20, 0, 0.1, 0.1)
        self.reset_phase()
        self.read_error_phase()
        self.discard_error_phase()
        self.followers_phase()
        self.fence_phase()
        self.fence_ack_phase()
        self.epoch_wrap_phase()
        self.row_reset_phase()
        self.events.append(("W",))
        self.events.append(("X",))

    # Output
    def write(self, folder):
        with (folder / "stimulus.txt").open("w") as out:
            setup = self.setup
            out.write(f"C {setup.local_mac:012x} {setup.local_ip:08x} {setup.pkey:04x} "
                      f"{setup.ttl} {setup.tos}\n")
            for qpn, row in setup.table.items():
                out.write(f"Q {qpn} {row['dmac']:012x} {row['dip']:08x} {row['sport']} "
                          f"{row['dqpn']:06x}\n")
            for event in self.events:
                if event[0] == "D":
                    self.write_desc(out, self.descs[event[1]])
                else:
                    out.write(" ".join(str(item) for item in event) + "\n")
        plan = {"phases": self.phases, "descs": self.descs}
        (folder / "plan.json").write_text(json.dumps(plan))

    @staticmethod
    def write_desc(out, desc):
        out.write(
            f"D {desc['id']} {desc['port']} {desc['qpn']} {desc['epoch']} {desc['gen']} "
            f"{desc['job']} {desc['opcode']} {desc['psn']:06x} {desc['ack_req']} "
            f"{desc['syndrome']} {desc['msn']:06x} {desc['va']:016x} {desc['rkey']:08x} "
            f"{desc['rlen']:08x} {desc['plen']} {desc['offset']} {desc['inline']} "
            f"{desc['job_last']} {desc['stall']} {desc['error_beat']} {desc['arrive']} "
            f"{desc['hold']} {desc['marked']} {len(desc['beats'])}\n")
        for beat in desc["beats"]:
            out.write(bytes.fromhex(beat)[::-1].hex() + "\n")


# Capture reading
def read_capture(path):
    beats = []
    accepts = {}
    releases = {}
    reports = []
    error_reports = []
    holds = []
    request_errors = []
    counters = []
    marks = []
    broadcasts = []
    busy = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        tag = fields[0]
        if tag == "T":
            cycle, keep, last, user = (int(value) for value in fields[1:5])
            beats.append((cycle, keep, last, user, bytes.fromhex(fields[5])[::-1]))
        elif tag == "A":
            accepts[int(fields[1])] = int(fields[2])
        elif tag == "L":
            releases[int(fields[1])] = int(fields[2])
        elif tag == "J":
            reports.append(tuple(int(value) for value in fields[1:7]))
        elif tag == "F":
            error_reports.append(tuple(int(value) for value in fields[1:5]))
        elif tag == "H":
            holds.append((int(fields[1]), int(fields[2])))
        elif tag == "R":
            request_errors.append(tuple(int(value) for value in fields[1:5]))
        elif tag == "K":
            counters.append(tuple(int(value) for value in fields[1:5]))
        elif tag in ("M", "Z"):
            marks.append((tag, int(fields[1]), int(fields[2])))
        elif tag in ("O", "C"):
            broadcasts.append((tag, int(fields[1]), int(fields[2])))
        elif tag == "B":
            busy.append((int(fields[1]), int(fields[2])))

    # Assemble frames, dropping one that a reset cut
    resets = [cycle for tag, _, cycle in marks if tag == "Z"]
    frames = []
    current = None
    for cycle, keep, last, user, data in beats:
        if current is not None and any(current["start"] <= reset < cycle for reset in resets):
            current = None
        if current is None:
            current = {"start": cycle, "data": b"", "beats": 0}
        current["data"] += data[:keep]
        current["beats"] += 1
        if last:
            current["end"] = cycle
            current["aborted"] = bool(user)
            frames.append(current)
            current = None
    return (frames, accepts, releases, reports, error_reports, request_errors, counters, marks,
            broadcasts, holds, busy)


class Checker:
    """Matches captured frames to descriptors and checks the phase rules."""

    def __init__(self, plan, capture):
        self.phases = plan["phases"]
        self.descs = plan["descs"]
        (self.frames, self.accepts, self.releases, self.reports, self.error_reports,
         self.request_errors, self.counters, self.marks, self.broadcasts, self.holds,
         self.busy) = capture
        self.errors = []
        self.results = []

    def error(self, text):
        self.errors.append(text)
        if len(self.errors) <= 30:
            print(f"FAIL {text}", flush=True)

    def phase_windows(self):
        """Cycle window of each phase and the cycle of the reset, if any."""
        starts = [(cycle, phase) for tag, phase, cycle in self.marks if tag == "M"]
        windows = {}
        for index, (cycle, phase) in enumerate(starts):
            end = starts[index + 1][0] if index + 1 < len(starts) else None
            windows[phase] = (cycle, end)
        resets = [cycle for tag, _, cycle in self.marks if tag == "Z"]
        return windows, resets

    def match(self):
        windows, resets = self.phase_windows()
        matched = {}
        for phase_index, phase in enumerate(self.phases):
            start, end = windows.get(phase_index, (None, None))
            if start is None:
                self.error(f"phase {phase['name']} never started")
                continue
            frames = [frame for frame in self.frames
                      if frame["start"] >= start and (end is None or frame["start"] < end)]
            cut = [cycle for cycle in resets if cycle >= start and (end is None or cycle < end)]
            queues = {port: [desc for desc in self.descs
                             if desc["phase"] == phase_index and desc["port"] == port
                             and not desc["drop"]] for port in range(4)}
            for frame in frames:
                if cut and frame["start"] >= cut[0]:
                    self.error(f"phase {phase['name']}: frame after the reset at {cut[0]}")
                    continue
                desc = self.take(queues, frame, phase)
                if desc is None:
                    self.error(f"phase {phase['name']}: frame at cycle {frame['start']} "
                               f"matches no queue head ({len(frame['data'])} bytes, "
                               f"aborted {frame['aborted']}): {frame['data'][:64].hex()}")
                    continue
                matched[desc["id"]] = frame
            for port, queue in queues.items():
                if queue and not cut:
                    self.error(f"phase {phase['name']}: {len(queue)} {PORT_NAMES[port]} "
                               f"frames missing, first id {queue[0]['id']}")
        for desc in self.descs:
            if desc["drop"] and desc["id"] in matched:
                self.error(f"stale descriptor {desc['id']} was sent")
        return matched

    def take(self, queues, frame, phase):
        for port, queue in queues.items():
            if not queue:
                continue
            desc = queue[0]
            verdict = self.judge(desc, frame, phase)
            if verdict is None:
                continue
            if verdict:
                self.error(f"descriptor {desc['id']} ({PORT_NAMES[port]}, phase "
                           f"{phase['name']}): {verdict}")
            queue.pop(0)
            return desc
        return None

    def judge(self, desc, frame, phase):
        """None if the frame is not this descriptor's, '' if it is and correct, else a fault."""
        expected = bytes.fromhex(desc["frame"])
        data = frame["data"]
        if not frame["aborted"]:
            if data == expected:
                if desc.get("expect") == "abort":
                    return "sent whole, expected an abort"
                if desc["fault_beat"] is not None:
                    return "sent whole despite an error beat"
                return ""
            if data[:54] == expected[:54] and len(data) >= 54:
                return self.difference(data, expected)
            return None
        abort_beat = frame["beats"] - 1
        prefix = abort_beat * BEAT
        if len(data) < 54 and prefix == 0:
            return None
        if data[:min(prefix, 54)] != expected[:min(prefix, 54)]:
            return None
        # A frame aborted in its first beat carries no IPv4 checksum, so it is known by the rest
        # of its base header
        if prefix == 0 and (data[:IPV4_CHECKSUM] != expected[:IPV4_CHECKSUM]
                            or data[IPV4_CHECKSUM + 2:54] != expected[IPV4_CHECKSUM + 2:54]):
            return None
        if data[:prefix] != expected[:prefix]:
            return "aborted frame differs before the abort: " + self.difference(
                data[:prefix], expected[:prefix])
        if len(data) != prefix + BEAT:
            return f"abort beat carries {len(data) - prefix} bytes, not {BEAT}"
        allowed = []
        if desc["fault_beat"] is not None:
            allowed.append(desc["fault_beat"])
        if desc["stall"] != 255 and desc.get("expect") != "complete":
            allowed.append(desc["stall_beat"])
        if abort_beat not in allowed:
            return f"aborted at beat {abort_beat}, allowed {allowed}"
        return ""

    @staticmethod
    def difference(data, expected):
        if len(data) != len(expected):
            return f"length {len(data)}, expected {len(expected)}"
        for index, (got, want) in enumerate(zip(data, expected)):
            if got != want:
                return f"byte {index} is {got:02x}, expected {want:02x}"
        return "equal"

    def check_rules(self, matched):
        for phase_index, phase in enumerate(self.phases):
            descs = [desc for desc in self.descs if desc["phase"] == phase_index]
            kind = phase["kind"]
            if kind == "latency":
                self.check_latency(descs, matched)
            elif kind == "rate_small":
                self.check_rate_small(descs, matched)
            elif kind == "rate_large":
                self.check_rate_large(phase, descs, matched)
            elif kind == "order_ack_first":
                self.check_ack_first(phase, matched)
            elif kind == "order_retx_rule":
                self.check_retx_rule(phase, descs, matched)
            elif kind == "order_round_robin":
                self.check_round_robin(descs, matched)
            elif kind == "followers":
                self.check_followers(phase, matched)
            elif kind == "fence":
                self.check_fence(phase, descs, matched)
            elif kind == "fence_ack":
                self.check_fence_ack(phase, descs, matched)
            elif kind == "underrun":
                aborted = sum(1 for desc in descs if desc["id"] in matched
                              and matched[desc["id"]]["aborted"])
                self.results.append(f"underrun phase: {aborted} aborted frames, each as "
                                    f"predicted by the start threshold model")
            elif kind == "read_errors":
                aborted = sum(1 for desc in descs if desc["id"] in matched
                              and matched[desc["id"]]["aborted"])
                self.results.append(f"read error phase: {aborted} aborted frames, each at its "
                                    f"error beat or underrun")
            elif kind == "epoch_wrap":
                self.check_epoch_wrap(phase, descs)
            elif kind == "row_reset":
                self.check_row_reset(phase, descs, matched)
            elif kind == "random":
                aborted = sum(1 for desc in descs if desc["id"] in matched
                              and matched[desc["id"]]["aborted"])
                dropped = sum(1 for desc in descs if desc["drop"])
                self.results.append(f"{phase['name']}: {len(descs)} descriptors, "
                                    f"{aborted} aborted, {dropped} stale drops")
        self.check_reports(matched)
        self.check_counters()

    def check_latency(self, descs, matched):
        for desc in descs:
            if desc["id"] not in matched or desc["id"] not in self.accepts:
                continue
            latency = matched[desc["id"]]["start"] - self.accepts[desc["id"]]
            host, _, shift, _ = placement(desc)
            # A new request or response with host payload is never taken straight from its
            # port, so it reaches the head of its queue one cycle after it is accepted. A
            # payload that starts before its header ends takes one more cycle.
            limit = LATENCY_TARGET + (1 if host else 0) + (1 if shift < 0 else 0)
            label = (f"{PORT_NAMES[desc['port']]} opcode 0x{desc['opcode']:02x}, "
                     f"{'host' if host else ('inline' if desc['inline'] else 'no')} payload "
                     f"{desc['plen']} bytes")
            self.results.append(f"latency {latency} cycles, descriptor accepted to first beat: "
                                f"{label}")
            if latency > limit:
                self.error(f"latency {latency} above {limit} for {label}")

    def check_rate_small(self, descs, matched):
        frames = [matched[desc["id"]] for desc in descs if desc["id"] in matched]
        start = min(frame["start"] for frame in frames)
        end = max(frame["end"] for frame in frames)
        writes = sum(1 for desc in descs if desc["port"] == PORT_REQ)
        cycles = end - start + 1
        pair = cycles / writes
        self.results.append(f"small frames: {writes} Writes (3 beats) and {writes} ACKs "
                            f"(1 beat) in {cycles} cycles, one pair every {pair:.3f} cycles")
        if pair > SMALL_PAIR_CYCLES + 0.05:
            self.error(f"small frame rate {pair:.3f} cycles per pair, target "
                       f"{SMALL_PAIR_CYCLES}")

    def check_rate_large(self, phase, descs, matched):
        frames = [matched[desc["id"]] for desc in descs if desc["id"] in matched]
        start = min(frame["start"] for frame in frames)
        end = max(frame["end"] for frame in frames)
        beats = sum(frame["beats"] for frame in frames)
        rate = beats / (end - start + 1)
        note = phase["checks"]["note"]
        self.results.append(f"4 KiB frames ({note}): {beats} beats in {end - start + 1} "
                            f"cycles, {rate:.4f} beats per cycle")
        if phase["checks"]["offset"] <= 54 and rate < LARGE_BEATS_PER_CYCLE - 1e-9:
            self.error(f"4 KiB frames ({note}) at {rate:.4f} beats per cycle")

    def order_of(self, ids, matched):
        return [desc_id for desc_id in sorted(ids, key=lambda item: matched[item]["start"])]

    def check_ack_first(self, phase, matched):
        checks = phase["checks"]
        ids = checks["first"] + checks["rest"]
        if any(desc_id not in matched for desc_id in ids):
            self.error("ACK-first phase lost frames")
            return
        order = self.order_of(ids, matched)
        if order[:3] != checks["first"]:
            self.error(f"order after the long frame {order}, expected ACK then retransmit "
                       f"first: {checks['first']}")
        else:
            self.results.append("order: ACK first, then the retransmit, then new request and "
                                "response in turn")

    def check_retx_rule(self, phase, descs, matched):
        held = phase["checks"]["held"]
        if held not in matched or held not in self.releases:
            self.error("retransmit rule phase lost the held frame")
            return
        release = self.releases[held]
        start = matched[held]["start"]
        before = sum(1 for desc in descs if desc["id"] in matched and desc["id"] != held
                     and matched[desc["id"]]["start"] < release)
        if before == 0:
            self.error("no frame passed the waiting retransmit")
        if start - release > RETX_RELEASE_CYCLES:
            self.error(f"retransmit started {start - release} cycles after its payload came, "
                       f"limit {RETX_RELEASE_CYCLES}")
        self.results.append(f"order: {before} frames passed the waiting retransmit, which "
                            f"started {start - release} cycles after its payload came")

    def check_followers(self, phase, matched):
        resent = phase["checks"]["resent"]
        new = phase["checks"]["new"]
        ids = resent + [new]
        if any(desc_id not in matched or desc_id not in self.accepts for desc_id in ids):
            self.error("followers phase lost frames")
            return
        if matched[new]["start"] > matched[resent[0]]["start"]:
            self.error("the new packet of the other QP did not pass the waiting re-sent packets")
        # A re-sent descriptor is taken from its port only as its frame starts
        late = [desc_id for desc_id in resent
                if matched[desc_id]["start"] - self.accepts[desc_id] > LATENCY_TARGET]
        if late:
            self.error(f"re-sent descriptors {late} taken before their frames started")
        if self.accepts[resent[0]] < matched[new]["start"]:
            self.error("the first re-sent descriptor was taken while its payload was missing")
        lead = matched[resent[0]]["start"] - matched[new]["start"]
        self.results.append(f"followers: the other QP's packet left {lead} cycles before the "
                            f"re-sent packets, each frame with its own payload")

    def phase_broadcasts(self, phase):
        """Offers and takes of the broadcasts made in one phase."""
        windows, _ = self.phase_windows()
        start, end = windows.get(self.phases.index(phase), (None, None))
        inside = [(tag, qpn, cycle) for tag, qpn, cycle in self.broadcasts
                  if start is not None and cycle >= start and (end is None or cycle < end)]
        offers = [(qpn, cycle) for tag, qpn, cycle in inside if tag == "O"]
        takes = [(qpn, cycle) for tag, qpn, cycle in inside if tag == "C"]
        return offers, takes

    def fence_report(self, take):
        """Cycles at which the fence rose and then fell after a take, or None."""
        rises = [cycle for cycle, value in self.busy if value == 1 and cycle > take]
        if not rises:
            return None, None
        falls = [cycle for cycle, value in self.busy if value == 0 and cycle > rises[0]]
        return rises[0], (falls[0] if falls else None)

    def check_fence_ack(self, phase, descs, matched):
        checks = phase["checks"]
        offers, takes = self.phase_broadcasts(phase)
        if len(offers) != 1 or len(takes) != 1:
            self.error(f"fence_ack phase: {len(offers)} broadcasts offered, {len(takes)} taken")
            return
        (_, offer), (_, take) = offers[0], takes[0]
        if take - offer > 1:
            self.error(f"fence_ack phase: change into ERR waited {take - offer} cycles")
        taken_before = [ident for ident in checks["acks"]
                        if ident in self.accepts and self.accepts[ident] < offer]
        if len(taken_before) != len(checks["acks"]):
            self.error(f"fence_ack phase: {len(taken_before)} of {len(checks['acks'])} ACKs "
                       f"taken before the change was offered")
        rise, fall = self.fence_report(take)
        if rise is None or rise > take + 1 or fall is None:
            self.error(f"fence_ack phase: no report of the change taken at {take} "
                       f"(rise {rise}, fall {fall})")
            return
        for ident in checks["acks"]:
            if ident not in matched:
                self.error(f"fence_ack phase lost ACK {ident}")
            elif matched[ident]["end"] >= fall:
                self.error(f"ACK {ident} of the stopped QP ended at cycle {matched[ident]['end']}, "
                           f"after the change into ERR was reported at {fall}")
        self.results.append(f"fence_ack: {len(taken_before)} ACKs queued before the change, "
                            f"which was reported {fall - take} cycles after its take")

    def check_fence(self, phase, descs, matched):
        checks = phase["checks"]
        offers, takes = self.phase_broadcasts(phase)
        if len(offers) != 4 or len(takes) != 4:
            self.error(f"fence phase: {len(offers)} broadcasts offered, {len(takes)} taken")
            return
        for (qpn, offer), (_, take) in zip(offers, takes):
            if take - offer > 1:
                self.error(f"fence phase: change of QP {qpn} waited {take - offer} cycles")
        (_, event_take), (_, stop_offer), (_, stop_take) = takes[0], offers[1], takes[1]
        first = checks["first"]
        if first not in matched:
            self.error("fence phase lost the long frame")
            return
        if matched[first]["start"] >= stop_offer:
            self.error("the long frame did not start before the change into ERR")
        if matched[first]["end"] <= stop_take:
            self.error("the long frame left before the change into ERR was taken")
        # An error event's change raises no report
        early = [cycle for cycle, value in self.busy if event_take <= cycle < stop_offer]
        if early:
            self.error(f"the fence moved at cycles {early} after an error event's change")
        # Every frame started before the command's change has left before it is reported
        rise, fall = self.fence_report(stop_take)
        if rise is None or rise > stop_take + 1 or fall is None:
            self.error(f"fence phase: no report of the change taken at {stop_take} "
                       f"(rise {rise}, fall {fall})")
            return
        started = [frame for frame in self.frames if frame["start"] < stop_offer]
        open_frames = [frame["start"] for frame in started if frame["end"] >= fall]
        if open_frames:
            self.error(f"change into ERR reported at cycle {fall} before frames starting at "
                       f"{open_frames} had left")
        own = [desc for desc in descs if desc["qpn"] == checks["qpn"] and desc["id"] in matched
               and matched[desc["id"]]["start"] > stop_take]
        if own:
            self.error(f"frames of the stopped QP left after the change was taken: "
                       f"{[desc['id'] for desc in own]}")
        self.results.append(f"fence: change into ERR taken at once and reported {fall - stop_take} "
                            f"cycles later, after the QP's frame on the MAC port")

    def check_epoch_wrap(self, phase, descs):
        held = phase["checks"]["held"]
        queued = held[0]
        marked = sum(1 for desc in descs if desc["marked"])
        # The new request waits in the builder's queue from before the updates to its release
        if queued not in self.accepts or queued not in self.releases or \
                self.accepts[queued] >= self.releases[queued]:
            self.error(f"epoch wrap: descriptor {queued} was not in the builder's queue while "
                       f"its epoch came round")
        else:
            self.results.append(f"epoch wrap: {len(held)} descriptors dropped after 16 epoch "
                                f"updates of their QPs, {marked} dropped for the scheduler's "
                                f"mark")

    def check_row_reset(self, phase, descs, matched):
        queued = phase["checks"]["held"][0]
        cut = [desc for desc in descs if desc["silent"] and not desc["drop"]]
        if queued not in self.accepts or queued not in self.releases or \
                self.accepts[queued] >= self.releases[queued]:
            self.error(f"row reset: descriptor {queued} was not in the builder's queue at the "
                       f"row reset")
        elif any(desc["id"] not in matched or not matched[desc["id"]]["aborted"] for desc in cut):
            self.error("row reset: a frame cut by an underrun was not sent aborted")
        else:
            dropped = sum(1 for desc in descs if desc["silent"] and desc["drop"])
            self.results.append(f"row reset: {dropped} requests built before a row reset "
                                f"dropped, {len(cut)} frames cut by an underrun around one")

    def check_round_robin(self, descs, matched):
        sent = sorted((desc for desc in descs if desc["id"] in matched),
                      key=lambda desc: matched[desc["id"]]["start"])
        ports = [desc["port"] for desc in sent]
        last = max(index for index, port in enumerate(ports) if port != ports[-1])
        repeats = sum(1 for index in range(1, last + 1) if ports[index] == ports[index - 1])
        if repeats > 1:
            self.error(f"new requests and responses did not take turns: "
                       f"{''.join('qr'[port == PORT_RSP] for port in ports)}")
        else:
            self.results.append("order: new requests and responses took turns")

    @staticmethod
    def underrun_cut(desc, frame):
        """Whether a response frame ended for a missing beat rather than on its error beat."""
        if not frame["aborted"]:
            return False
        _, beats, _, _ = placement(desc)
        if desc["stall"] != 255 and frame["beats"] - 1 == desc["stall_beat"] and \
                desc["stall"] <= desc["error_beat"] < beats:
            return True
        return desc["fault_beat"] is None

    def check_reports(self, matched):
        expected = []
        for desc in self.descs:
            # Every response frame is reported as it leaves, aborted ones and those that
            # are not the last of their job included, with its PSN and, for a frame cut by an
            # underrun, the mark that has it sent again
            if desc["port"] == PORT_RSP and desc["id"] in matched:
                frame = matched[desc["id"]]
                expected.append((frame["end"] + 1, desc["qpn"], desc["gen"], desc["job"],
                                 desc["psn"], int(self.underrun_cut(desc, frame))))
        expected.sort()
        if sorted(self.reports) != expected:
            missing = set(expected) - set(self.reports)
            extra = set(self.reports) - set(expected)
            self.error(f"frame reports differ: {len(missing)} missing, {len(extra)} unexpected, "
                       f"for example {sorted(missing)[:2]} {sorted(extra)[:2]}")
        else:
            not_last = sum(1 for desc in self.descs
                           if desc["port"] == PORT_RSP and desc["id"] in matched
                           and not desc["job_last"])
            aborted = sum(1 for desc in self.descs
                          if desc["port"] == PORT_RSP and desc["id"] in matched
                          and matched[desc["id"]]["aborted"])
            marked = sum(item[5] for item in expected)
            if not_last == 0 or marked == 0 or marked == aborted:
                self.error(f"frame reports not exercised: {not_last} frames not last of their "
                           f"job, {aborted} aborted, {marked} of them cut by an underrun")
            else:
                self.results.append(f"frame reports: {len(expected)}, each one cycle after its "
                                    f"response frame ({not_last} not last of their job, "
                                    f"{aborted} aborted, {marked} of them marked as cut by an "
                                    f"underrun)")

        # A response frame aborted by an error beat is reported to the read response engine
        # with its frame report. An error beat in the rest that the builder discards after an
        # underrun is reported once, later, naming the frame's job, and the builder holds the
        # engine's retirement from the frame's report until then. A request frame is not
        # reported there.
        # A response frame whose QP had a row reset before its rest was discarded reports no
        # error from that rest.
        expected = []
        late = []
        silent = []
        underruns = 0
        for desc in self.descs:
            if desc["port"] != PORT_RSP or desc["id"] not in matched:
                continue
            frame = matched[desc["id"]]
            _, beats, _, _ = placement(desc)
            if frame["aborted"] and desc["stall"] != 255 and \
                    frame["beats"] - 1 == desc["stall_beat"] and \
                    desc["stall"] <= desc["error_beat"] < beats:
                (silent if desc["silent"] else late).append(desc)
            elif desc["fault_beat"] is not None:
                expected.append((frame["end"] + 1, desc["qpn"], desc["gen"], desc["job"]))
            elif frame["aborted"]:
                underruns += 1
        reports = sorted(self.error_reports)
        missing = [item for item in expected if item not in reports]
        for item in expected:
            if item in reports:
                reports.remove(item)
        late_missing = []
        unheld = []
        for desc in late:
            end = matched[desc["id"]]["end"]
            found = [item for item in reports
                     if item[1:] == (desc["qpn"], desc["gen"], desc["job"]) and item[0] > end + 1]
            if not found:
                late_missing.append(desc["id"])
                continue
            reports.remove(found[0])
            if not self.held(end + 1, found[0][0]):
                unheld.append(desc["id"])
        if missing or late_missing or reports:
            self.error(f"read error reports differ: {len(missing)} frame reports missing, for "
                       f"example {missing[:2]}, off-frame reports missing for descriptors "
                       f"{late_missing[:4]}, {len(reports)} unexpected, for example {reports[:2]}")
        elif unheld:
            self.error(f"retirement not held until the off-frame read error of descriptors "
                       f"{unheld[:4]}")
        elif not expected or not underruns or not late or not silent:
            self.error(f"read error reports not exercised: {len(expected)} error aborts, "
                       f"{len(late)} off-frame errors, {underruns} other underrun aborts of "
                       f"response frames, {len(silent)} after a row reset")
        else:
            self.results.append(f"read error reports: {len(expected)}, each one cycle after its "
                                f"aborted response frame, {len(late)} for error beats discarded "
                                f"after an underrun, each under the hold, none for {underruns} "
                                f"other response frames cut by an underrun, none for "
                                f"{len(silent)} whose QP had a row reset")

        # A request frame aborted by an error beat is reported to the tracker with its PSN one
        # cycle after the frame. An error beat that no frame takes, in the rest of a request cut
        # by an underrun or in a stale request, is reported once, at any time after the
        # descriptor was accepted.
        # A request built before a row reset of its QP reports no read error at all.
        expected = []
        late = []
        silent = []
        underruns = 0
        for desc in self.descs:
            if desc["port"] not in (PORT_REQ, PORT_RETX):
                continue
            host, beats, _, _ = placement(desc)
            if desc["drop"]:
                if host and desc["error_beat"] < beats:
                    (silent if desc["silent"] else late).append(desc)
                continue
            if desc["id"] not in matched:
                continue
            frame = matched[desc["id"]]
            if frame["aborted"] and desc["stall"] != 255 and \
                    frame["beats"] - 1 == desc["stall_beat"] and \
                    desc["stall"] <= desc["error_beat"] < beats:
                (silent if desc["silent"] else late).append(desc)
            elif desc["fault_beat"] is not None:
                expected.append((frame["end"] + 1, desc["qpn"], desc["gen"], desc["psn"]))
            elif frame["aborted"]:
                underruns += 1
        expected.sort()
        reports = sorted(self.request_errors)
        missing = [item for item in expected if item not in reports]
        for item in expected:
            if item in reports:
                reports.remove(item)
        late_missing = []
        for desc in late:
            accepted = self.accepts.get(desc["id"], 0)
            found = [item for item in reports
                     if item[1:] == (desc["qpn"], desc["gen"], desc["psn"]) and item[0] > accepted]
            if found:
                reports.remove(found[0])
            else:
                late_missing.append(desc["id"])
        if missing or late_missing or reports:
            self.error(f"request error reports differ: {len(missing)} frame reports missing, "
                       f"for example {missing[:2]}, off-frame reports missing for descriptors "
                       f"{late_missing[:4]}, {len(reports)} unexpected, for example {reports[:2]}")
        elif not expected or not any(desc["drop"] for desc in late) or \
                all(desc["drop"] for desc in late) or not any(desc["drop"] for desc in silent) or \
                all(desc["drop"] for desc in silent):
            self.error(f"request error reports not exercised: {len(expected)} frames cut by an "
                       f"error, {len(late)} off-frame errors, {len(silent)} after a row reset")
        else:
            stale = sum(1 for desc in late if desc["drop"])
            self.results.append(f"request error reports: {len(expected)}, each one cycle after "
                                f"its aborted request frame, {len(late) - stale} for error beats "
                                f"discarded after an underrun, {stale} for stale requests, none "
                                f"for {underruns} other request frames cut by an underrun, none "
                                f"for {len(silent)} requests with error beats made old by a row "
                                f"reset")

    def held(self, first, last):
        """True if the retirement hold was high in every cycle from first to last."""
        level = 0
        for cycle, value in self.holds:
            if cycle > first:
                break
            level = value
        if not level:
            return False
        return not any(first < cycle <= last and not value for cycle, value in self.holds)

    def check_counters(self):
        windows, resets = self.phase_windows()
        boundaries = resets + [None]
        begin = 0
        # The counters are written in the cycle the reset starts, when the strobes of the two
        # frames that ended last are still on their way
        for index, (frames, aborts, stale, cycle) in enumerate(self.counters):
            end = boundaries[index] if index < len(boundaries) else None
            window = [frame for frame in self.frames if frame["end"] >= begin
                      and (end is None or frame["end"] < end - 1)]
            if frames != len(window):
                self.error(f"frame counter {frames}, captured {len(window)}")
            captured_aborts = sum(1 for frame in window if frame["aborted"])
            if aborts != captured_aborts:
                self.error(f"abort counter {aborts}, captured {captured_aborts}")
            if end is None:
                phases_after = {phase for phase, (start, _) in windows.items() if start >= begin}
                drops = sum(1 for desc in self.descs if desc["drop"]
                            and desc["phase"] in phases_after)
                if stale != drops:
                    self.error(f"stale drop counter {stale}, expected {drops}")
            else:
                phases_before = {phase for phase, (start, _) in windows.items()
                                 if begin <= start < end}
                drops = sum(1 for desc in self.descs if desc["drop"]
                            and desc["phase"] in phases_before)
                if stale != drops:
                    self.error(f"stale drop counter {stale} before the reset, expected {drops}")
            self.results.append(f"counters up to cycle {cycle}: {frames} frames, {aborts} "
                                f"aborts, {stale} stale drops")
            begin = end + 1 if end is not None else begin

    def run(self):
        matched = self.match()
        self.check_rules(matched)
        sent = sum(1 for desc in self.descs if desc["id"] in matched)
        self.results.append(f"frames: {len(self.frames)} captured, {sent} of "
                            f"{len(self.descs)} descriptors sent, "
                            f"{sum(1 for desc in self.descs if desc['drop'])} dropped as stale")
        for line in self.results:
            print(f"model: {line}", flush=True)
        return not self.errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", choices=["generate", "compare"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--dir", type=Path, default=Path("."))
    parser.add_argument("--capture", type=Path, default=Path("capture.txt"))
    args = parser.parse_args()

    if args.command == "generate":
        print(f"model: generating stimulus with seed {args.seed}", flush=True)
        generator = Generator(args.seed)
        generator.build()
        generator.write(args.dir)
        print(f"model: {len(generator.descs)} descriptors in {len(generator.phases)} phases, "
              f"written to {args.dir / 'stimulus.txt'}", flush=True)
        return 0

    print(f"model: checking {args.capture}", flush=True)
    plan = json.loads((args.dir / "plan.json").read_text())
    checker = Checker(plan, read_capture(args.capture))
    passed = checker.run()
    print("model: PASS" if passed else f"model: FAIL ({len(checker.errors)} errors)",
          flush=True)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
