#!/usr/bin/env python3
"""Decode every frame of a capture with tshark and fail on a missing decode or a malformed frame.

A frame with a VLAN tag must decode as VLAN, a frame with EtherType 0x88F7 (directly or behind
one tag) as PTP, and a frame with EtherType 0x88E5 as MACsec.
"""

import shutil
import subprocess
import sys

from scapy.all import rdpcap


def main():
    if len(sys.argv) != 2:
        print("usage: pcap_decode.py CAPTURE", file=sys.stderr)
        return 2
    path = sys.argv[1]
    if shutil.which("tshark") is None:
        print("pcap_decode: FAIL tshark is not installed", flush=True)
        return 1
    packets = rdpcap(path)
    # Turn off the PRP trailer heuristic, which can read random bytes after a PTP message
    # as a PRP trailer; tshark fails on an unknown heuristic name
    result = subprocess.run(["tshark", "-r", path, "--disable-heuristic", "prp_eth",
                             "-T", "fields", "-E", "separator=|",
                             "-e", "frame.protocols", "-e", "_ws.malformed"],
                            capture_output=True, text=True)
    if result.returncode != 0:
        print(f"pcap_decode: FAIL tshark: {result.stderr.strip()}", flush=True)
        return 1
    rows = [line.split("|") for line in result.stdout.splitlines()]
    failures = []
    if len(rows) != len(packets):
        failures.append(f"tshark decoded {len(rows)} of {len(packets)} frames")
    for index, (row, packet) in enumerate(zip(rows, packets)):
        raw = bytes(packet)
        protocols = row[0].split(":")
        ethertype = int.from_bytes(raw[12:14], "big")
        if len(row) > 1 and row[1]:
            failures.append(f"frame {index}: malformed ({row[0]})")
        if ethertype == 0x88E5 and "macsec" not in protocols:
            failures.append(f"frame {index}: no MACsec decode ({row[0]})")
        if ethertype == 0x8100:
            if "vlan" not in protocols:
                failures.append(f"frame {index}: no VLAN decode ({row[0]})")
            ethertype = int.from_bytes(raw[16:18], "big")
        if ethertype == 0x88F7 and "ptp" not in protocols:
            failures.append(f"frame {index}: no PTP decode ({row[0]})")
    for failure in failures:
        print(f"pcap_decode: FAIL {failure}", flush=True)
    if failures:
        return 1
    print(f"pcap_decode: {len(packets)} frames decoded", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
