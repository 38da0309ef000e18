#!/usr/bin/env python3
# RoCEv2 capture check

import argparse
import os
import shutil
import subprocess
import sys

SEVERITY_WARNING = 0x00600000
ROCE_PROTOCOLS = "eth:ethertype:ip:udp:infiniband"
ROCE_PORT = 4791


def fail(message):
    print(f"pcap_check: FAIL: {message}")
    sys.exit(1)


def read_exemptions(path):
    exempt = {}
    with open(path, encoding="ascii") as side:
        for number, line in enumerate(side, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split()
            if len(fields) != 2 or not fields[0].isdigit() or int(fields[0]) < 1:
                fail(f"{path}:{number}: cannot parse '{text}'")
            exempt[int(fields[0])] = fields[1]
    return exempt


# Recompute every ICRC with scapy's RoCE layer
def check_icrc(path, exempt):
    # Import only these layers, because loading scapy.all takes longer than checking most captures
    try:
        from scapy.compat import raw
        from scapy.contrib.roce import BTH
        from scapy.layers.inet import IP, UDP
        from scapy.layers.l2 import Ether
        from scapy.utils import rdpcap
    except ImportError as error:
        fail(f"scapy is not available ({error})")

    faults = []
    frames = rdpcap(path)
    for number, frame in enumerate(frames, 1):
        if number in exempt:
            continue
        if not (Ether in frame and IP in frame and UDP in frame and BTH in frame):
            faults.append(f"frame {number}: not Ethernet/IPv4/UDP/BTH")
            continue
        if frame[UDP].dport != ROCE_PORT:
            faults.append(f"frame {number}: UDP port {frame[UDP].dport}")
            continue

        # Judge the frame up to the IPv4 total length; beyond it only minimum-size padding
        ip_end = 14 + frame[IP].len
        data = raw(frame)
        if ip_end > len(data):
            faults.append(f"frame {number}: IPv4 length {frame[IP].len} past the frame end")
            continue
        if ip_end < len(data) and len(data) != 60:
            faults.append(f"frame {number}: {len(data) - ip_end} bytes after the IPv4 packet")
            continue
        frame = Ether(data[:ip_end])
        wire = data[ip_end - 4:ip_end]
        computed = frame[BTH].compute_icrc(None)
        if computed != wire:
            faults.append(f"frame {number}: ICRC {wire.hex()} but scapy computes {computed.hex()}")
    return len(frames), faults


def infiniband_heuristics(tshark):
    listing = subprocess.run([tshark, "-G", "heuristic-decodes"], capture_output=True, text=True,
                             check=False)
    if listing.returncode != 0:
        fail(f"tshark -G heuristic-decodes exited {listing.returncode}")
    names = []
    for line in listing.stdout.splitlines():
        fields = line.split("\t")
        if len(fields) >= 5 and fields[0] == "infiniband.payload":
            names.append(fields[4])
    return names


# Decode with tshark; payloads are opaque, so payload heuristics stay off
def check_tshark(path, exempt, frame_count):
    tshark = shutil.which("tshark")
    if tshark is None:
        fail("tshark is not installed")
    command = [tshark, "-r", path, "-n", "-o", "ip.check_checksum:TRUE"]
    for name in infiniband_heuristics(tshark):
        command += ["--disable-heuristic", name]
    command += ["-T", "fields", "-E", "separator=/t", "-E", "occurrence=a", "-E", "aggregator=,"]
    for field in ("frame.number", "frame.protocols", "udp.dstport", "infiniband.bth.opcode",
                  "_ws.malformed", "_ws.expert.severity", "_ws.expert.message"):
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        fail(f"tshark exited {result.returncode}: {result.stderr.strip()}")

    faults = []
    lines = result.stdout.splitlines()
    if len(lines) != frame_count:
        fail(f"tshark listed {len(lines)} frames, scapy read {frame_count}")
    for line in lines:
        fields = line.split("\t")
        if len(fields) != 7 or not fields[0].isdigit():
            fail(f"cannot parse tshark line '{line}'")
        number, protocols, port, opcode, malformed, severity, message = fields
        number = int(number)
        if number in exempt:
            continue
        if malformed:
            faults.append(f"frame {number}: malformed ({message})")
        severities = [int(value, 0) for value in severity.split(",") if value]
        if any(value >= SEVERITY_WARNING for value in severities):
            faults.append(f"frame {number}: expert info '{message}'")
        if not protocols.startswith(ROCE_PROTOCOLS) or port != str(ROCE_PORT) or not opcode:
            faults.append(f"frame {number}: decoded as {protocols} port {port}")
    return faults


def read_naks(path):
    naks = []
    if not os.path.isfile(path):
        return naks
    with open(path, encoding="ascii") as listing:
        for number, line in enumerate(listing, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split()
            if len(fields) != 3 or not all(field.isdigit() for field in fields):
                fail(f"{path}:{number}: cannot parse '{text}'")
            naks.append(tuple(int(field) for field in fields))
    return naks


# Error NAKs as tshark decodes them must be exactly those the testbench listed
def check_naks(path, exempt, expected):
    tshark = shutil.which("tshark")
    command = [tshark, "-r", path, "-n", "-Y",
               "infiniband.bth.opcode == 17 && infiniband.aeth.syndrome.opcode == 3 && "
               "infiniband.aeth.syndrome.error_code != 0",
               "-T", "fields", "-E", "separator=/t"]
    for field in ("frame.number", "infiniband.bth.destqp", "infiniband.bth.psn",
                  "infiniband.aeth.syndrome.error_code"):
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        fail(f"tshark exited {result.returncode}: {result.stderr.strip()}")
    seen = []
    for line in result.stdout.splitlines():
        fields = line.split("\t")
        if len(fields) != 4 or not all(field.strip() for field in fields):
            fail(f"cannot parse tshark NAK line '{line}'")
        number, qpn, psn, code = (int(field, 0) for field in fields)
        if number not in exempt:
            seen.append((qpn, psn, code))
    faults = []
    missing = list(seen)
    for nak in expected:
        if nak in missing:
            missing.remove(nak)
        else:
            faults.append(f"listed error NAK (QP {nak[0]}, PSN {nak[1]}, code {nak[2]}) not in the capture")
    for nak in missing:
        faults.append(f"error NAK (QP {nak[0]}, PSN {nak[1]}, code {nak[2]}) not listed")
    print(f"pcap_check: {len(seen)} error NAKs decoded by tshark, {len(expected)} listed")
    return faults


def main():
    parser = argparse.ArgumentParser(description="Check the RoCEv2 frames of a capture.")
    parser.add_argument("capture")
    parser.add_argument("--exempt", help="list of frames to skip (default CAPTURE.exempt)")
    parser.add_argument("--min-frames", type=int, default=1,
                        help="fewest frames the capture must hold")
    arguments = parser.parse_args()

    if not os.path.isfile(arguments.capture):
        fail(f"no capture {arguments.capture}")
    exempt_path = arguments.exempt or arguments.capture + ".exempt"
    if not os.path.isfile(exempt_path):
        fail(f"no exemption list {exempt_path}")
    exempt = read_exemptions(exempt_path)

    print(f"pcap_check: {arguments.capture}: recomputing ICRCs")
    frame_count, faults = check_icrc(arguments.capture, exempt)
    if frame_count < arguments.min_frames:
        fail(f"{frame_count} frames, expected at least {arguments.min_frames}")
    if any(number > frame_count for number in exempt):
        fail("exemption list names a frame past the end of the capture")
    print(f"pcap_check: {frame_count} frames, {len(exempt)} exempt; decoding with tshark")
    faults += check_tshark(arguments.capture, exempt, frame_count)
    faults += check_naks(arguments.capture, exempt, read_naks(arguments.capture + ".naks"))

    for fault in faults:
        print(f"pcap_check: {fault}")
    if faults:
        fail(f"{len(faults)} faults in {frame_count} frames")
    print(f"pcap_check: PASS: {frame_count} frames, {len(exempt)} exempt")


if __name__ == "__main__":
    main()
