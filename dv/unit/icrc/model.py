#!/usr/bin/env python3
"""RoCEv2 frames with ICRC and IPv4 checksums from scapy, for the ICRC testbench.

Writes frames.hex: a record count, then per record a line
"<bytes> <icrc> <icrc_match> <ipv4_checksum> <ipv4_good>" followed by one line per
64-byte beat, 128 hex digits with byte 0 of the beat in the last two digits.
Every record holds a whole frame including its ICRC field. The expected ICRC is the one
scapy computes over the frame without its last four bytes, icrc_match tells whether it
equals the carried field, ipv4_checksum is scapy's checksum of the header with its
checksum field cleared, and ipv4_good tells whether the carried header checks.
"""

import argparse
import random
import sys
import zlib
from pathlib import Path

from scapy.compat import raw
from scapy.contrib.roce import AETH, BTH
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Ether
from scapy.packet import Raw
from scapy.utils import checksum

BEAT_BYTES = 64
ETH_BYTES = 14
IPV4_BYTES = 20
UDP_BYTES = 8
BTH_BYTES = 12
ICRC_BYTES = 4
HEADER_BYTES = ETH_BYTES + IPV4_BYTES + UDP_BYTES + BTH_BYTES
ROCE_PORT = 4791

IPV4_START = ETH_BYTES
UDP_START = IPV4_START + IPV4_BYTES
BTH_START = UDP_START + UDP_BYTES

# Frame bytes the ICRC ignores: Ethernet header, TOS, TTL, IPv4 and UDP checksums, BTH resv8a
IGNORED_BYTES = (
    list(range(ETH_BYTES))
    + [IPV4_START + 1, IPV4_START + 8, IPV4_START + 10, IPV4_START + 11]
    + [UDP_START + 6, UDP_START + 7, BTH_START + 4]
)

# Frame bytes whose change makes scapy read the frame differently (type, IPv4 version and
# length, fragment, protocol, UDP port and length). Corruption avoids them.
LAYOUT_BYTES = [12, 13, 14, 16, 17, 20, 21, 23, 36, 37, 38, 39]

# RC opcodes with the extra header bytes each carries after the BTH
OPCODES = {
    0x00: 0,   # SEND_FIRST
    0x01: 0,   # SEND_MIDDLE
    0x02: 0,   # SEND_LAST
    0x04: 0,   # SEND_ONLY
    0x06: 16,  # RDMA_WRITE_FIRST, RETH
    0x07: 0,   # RDMA_WRITE_MIDDLE
    0x08: 0,   # RDMA_WRITE_LAST
    0x0A: 16,  # RDMA_WRITE_ONLY, RETH
    0x0C: 16,  # RDMA_READ_REQUEST, RETH
    0x0D: 4,   # RDMA_READ_RESPONSE_FIRST, AETH
    0x0E: 0,   # RDMA_READ_RESPONSE_MIDDLE
    0x0F: 4,   # RDMA_READ_RESPONSE_LAST, AETH
    0x10: 4,   # RDMA_READ_RESPONSE_ONLY, AETH
    0x11: 4,   # ACKNOWLEDGE, AETH
}
ACKNOWLEDGE = 0x11


def random_bytes(rng, count):
    return bytes(rng.getrandbits(8) for _ in range(count))


def random_mac(rng):
    return ":".join(f"{rng.getrandbits(8):02x}" for _ in range(6))


def random_ipv4(rng):
    return ".".join(str(rng.getrandbits(8)) for _ in range(4))


def build_frame(rng, length):
    """Build a RoCEv2 frame of length bytes before its ICRC."""
    room = length - HEADER_BYTES
    opcode = rng.choice([code for code, extra in OPCODES.items() if extra <= room])
    extra = OPCODES[opcode]
    payload_bytes = room - extra

    bth = BTH(
        opcode=opcode,
        solicited=rng.getrandbits(1),
        migreq=rng.getrandbits(1),
        padcount=(-payload_bytes) % 4,
        version=0,
        pkey=rng.choice([0xFFFF, rng.getrandbits(16)]),
        fecn=rng.getrandbits(1),
        becn=rng.getrandbits(1),
        resv6=rng.getrandbits(6),
        dqpn=rng.getrandbits(24),
        ackreq=rng.getrandbits(1),
        resv7=rng.getrandbits(7),
        psn=rng.getrandbits(24),
    )
    if opcode == ACKNOWLEDGE:
        body = AETH(syndrome=rng.getrandbits(8), msn=rng.getrandbits(24))
        body = body / Raw(random_bytes(rng, payload_bytes)) if payload_bytes else body
    else:
        body = Raw(random_bytes(rng, extra + payload_bytes)) if room else None

    packet = (
        Ether(dst=random_mac(rng), src=random_mac(rng), type=0x0800)
        / IP(
            tos=rng.getrandbits(8),
            ttl=rng.getrandbits(8),
            id=rng.getrandbits(16),
            flags=rng.choice([0, 2]),
            src=random_ipv4(rng),
            dst=random_ipv4(rng),
        )
        / UDP(sport=rng.getrandbits(16), dport=ROCE_PORT)
        / bth
    )
    if body is not None:
        packet = packet / body
    frame = raw(packet)
    if len(frame) != length + ICRC_BYTES:
        raise RuntimeError(f"built {len(frame)} bytes for a {length}-byte frame")
    return frame


def scapy_icrc(frame):
    """ICRC that scapy computes over frame without its last four bytes."""
    packet = Ether(frame)
    if not packet.haslayer(BTH) or raw(packet) != frame:
        return None
    packet[BTH].icrc = None
    rebuilt = raw(packet)
    if rebuilt[:-ICRC_BYTES] != frame[:-ICRC_BYTES]:
        return None
    return int.from_bytes(rebuilt[-ICRC_BYTES:], "little")


def masked_icrc(frame):
    """ICRC from zlib with the ignored fields set to ones, to confirm scapy's offsets."""
    body = bytearray(frame[ETH_BYTES:-ICRC_BYTES])
    for index in IGNORED_BYTES:
        if index >= ETH_BYTES:
            body[index - ETH_BYTES] = 0xFF
    return zlib.crc32(b"\xff" * 8 + bytes(body))


def ipv4_fields(frame):
    header = bytearray(frame[IPV4_START:IPV4_START + IPV4_BYTES])
    good = checksum(bytes(header)) == 0
    header[10:12] = b"\x00\x00"
    return checksum(bytes(header)), good


def record(frame, icrc):
    carried = int.from_bytes(frame[-ICRC_BYTES:], "little")
    ipv4_checksum, ipv4_good = ipv4_fields(frame)
    return frame, icrc, int(icrc == carried), ipv4_checksum, int(ipv4_good)


def corrupt(rng, frame, position):
    """Flip one bit at a byte position; None if scapy then reads the frame differently."""
    changed = bytearray(frame)
    changed[position] ^= 1 << rng.randrange(8)
    changed = bytes(changed)
    icrc = scapy_icrc(changed)
    if icrc is None:
        return None
    return record(changed, icrc)


def corrupt_somewhere(rng, frame, chooser):
    for _ in range(100):
        position = chooser(len(frame))
        if position in LAYOUT_BYTES:
            continue
        result = corrupt(rng, frame, position)
        if result is not None:
            return result
    raise RuntimeError("no usable bit to corrupt")


def write_records(path, records):
    beats = 0
    with path.open("w") as out:
        out.write(f"{len(records)}\n")
        for frame, icrc, match, ipv4_checksum, ipv4_good in records:
            out.write(f"{len(frame)} {icrc:08x} {match} {ipv4_checksum:04x} {ipv4_good}\n")
            for start in range(0, len(frame), BEAT_BYTES):
                beat = frame[start:start + BEAT_BYTES].ljust(BEAT_BYTES, b"\x00")
                out.write(beat[::-1].hex() + "\n")
                beats += 1
    return beats


def main():
    root = Path(__file__).resolve().parents[3]
    parser = argparse.ArgumentParser(description="Write ICRC test frames computed by scapy.")
    parser.add_argument("--output", type=Path, default=root / "build" / "icrc" / "frames.hex")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--max-beats", type=int, default=66,
                        help="longest frame without ICRC, in beats")
    parser.add_argument("--corrupt", type=int, default=1500,
                        help="frames with one random bit flipped")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    records = []
    disagreements = 0

    # Build every length
    lengths = range(HEADER_BYTES, args.max_beats * BEAT_BYTES + 1)
    print(f"model: building {len(lengths)} frames of {lengths[0]} to {lengths[-1]} bytes")
    for length in lengths:
        frame = build_frame(rng, length)
        icrc = scapy_icrc(frame)
        if icrc is None or icrc != int.from_bytes(frame[-ICRC_BYTES:], "little"):
            raise RuntimeError(f"scapy does not reproduce the ICRC of a {length}-byte frame")
        if masked_icrc(frame) != icrc:
            disagreements += 1
        records.append(record(frame, icrc))
        if length % 1000 == 0:
            print(f"model: built up to {length} bytes")
    if disagreements:
        print(f"model: FAIL, scapy and the masked zlib ICRC disagree on {disagreements} frames")
        return 1
    print("model: scapy ICRC matches zlib with TOS, TTL, checksums and BTH byte 4 set to ones")

    # Flip one bit in the fields the ICRC ignores
    ignored = [position for position in IGNORED_BYTES if position not in LAYOUT_BYTES]
    for position in ignored:
        for _ in range(4):
            frame = build_frame(rng, rng.randrange(HEADER_BYTES, 5 * BEAT_BYTES))
            result = corrupt(rng, frame, position)
            if result is None:
                raise RuntimeError(f"scapy cannot read a frame flipped at byte {position}")
            records.append(result)

    # Flip one bit in the ICRC field
    for _ in range(64):
        frame = build_frame(rng, rng.randrange(HEADER_BYTES, 4 * BEAT_BYTES))
        records.append(corrupt_somewhere(rng, frame, lambda size: size - 1 - rng.randrange(4)))

    # Flip one bit anywhere
    for _ in range(args.corrupt):
        if rng.random() < 0.8:
            length = rng.randrange(HEADER_BYTES, 4 * BEAT_BYTES)
        else:
            length = rng.randrange(HEADER_BYTES, args.max_beats * BEAT_BYTES + 1)
        frame = build_frame(rng, length)
        records.append(corrupt_somewhere(rng, frame, rng.randrange))

    flagged = sum(1 for item in records if not item[2])
    bad_headers = sum(1 for item in records if not item[4])
    print(f"model: {len(records)} records, {flagged} with a wrong ICRC, "
          f"{bad_headers} with a wrong IPv4 checksum")

    args.output.parent.mkdir(parents=True, exist_ok=True)
    beats = write_records(args.output, records)
    print(f"model: wrote {beats} beats to {args.output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
