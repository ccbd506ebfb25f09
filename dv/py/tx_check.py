#!/usr/bin/env python3
"""Decrypt the transmit capture, compare it with the posted frames and decode it with tshark.

The testbench writes the capture (nanosecond pcap, FCS stripped) and an expect file with the
transmit keys, the SC settings and every posted frame with its completion. A frame released near
an SA commit can name the SC settings it was built with, which then replace those of its SC. Every suite is
decrypted with scapy's MACsec layer (scapy.contrib.macsec), which covers the XPN suites
through its SSCI and salt arguments and runs AES-GCM from the cryptography package.
"""

import argparse
import shutil
import subprocess
import sys

from cryptography.exceptions import InvalidTag
from scapy.all import PcapWriter, Raw, rdpcap
from scapy.contrib.macsec import MACsec, MACsecSA

MACSEC_TYPE = 0x88E5
VLAN_TYPE = 0x8100
PTP_TYPE = 0x88F7
OFFSETS = {0: 0, 1: 30, 2: 50}


class Key:
    def __init__(self, fields):
        self.direction = fields[1]
        self.sc = int(fields[2])
        self.an = int(fields[3])
        self.suite = int(fields[4])
        self.slot = int(fields[5])
        key = bytes.fromhex(fields[6])
        self.key = key if self.suite & 1 else key[:16]
        self.ssci = int(fields[7], 16)
        self.salt = bytes.fromhex(fields[8])


class SecureChannel:
    def __init__(self, fields):
        self.sc = int(fields[1])
        self.an = int(fields[2])
        self.include_sci = int(fields[3]) != 0
        self.confidentiality = int(fields[4]) != 0
        self.offset = OFFSETS[int(fields[5])]
        self.sci = int(fields[6], 16)
        # ES and SCB are compared only where a frame names them
        self.end_station = None
        self.scb = None


class FrameSettings(SecureChannel):
    """SC settings that one frame was built with, when a commit changed them near its release."""

    def __init__(self, fields):
        self.cookie = int(fields[1])
        self.include_sci = int(fields[2]) != 0
        self.end_station = int(fields[3]) != 0
        self.scb = int(fields[4]) != 0
        self.confidentiality = int(fields[5]) != 0
        self.offset = OFFSETS[int(fields[6])]
        self.sci = int(fields[7], 16)


class Posted:
    def __init__(self, fields):
        self.cookie = int(fields[1])
        self.cls = int(fields[2])
        self.sc = int(fields[3])
        self.macsec = int(fields[4]) != 0
        self.status = int(fields[5]) if fields[5].isdigit() else -1
        self.an = int(fields[6]) if fields[6].isdigit() else -1
        # A record with unknown bits reads as x; the testbench reports it
        self.pn = int(fields[7], 16) if all(c in "0123456789abcdefABCDEF" for c in fields[7]) else -1
        self.frame = None if fields[8] == "-" else bytes.fromhex(fields[8])
        self.matched = False
        self.settings = None


def read_expect(path):
    keys, channels, posted, settings = {}, {}, [], {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "key" and len(fields) == 9:
                key = Key(fields)
                if key.direction == "tx":
                    keys[(key.sc, key.an)] = key
            elif fields[0] == "txsc" and len(fields) == 7:
                channel = SecureChannel(fields)
                channels[channel.sc] = channel
            elif fields[0] == "framesc" and len(fields) == 8:
                frame_settings = FrameSettings(fields)
                settings[frame_settings.cookie] = frame_settings
            elif fields[0] == "frame" and len(fields) == 9:
                posted.append(Posted(fields))
            else:
                raise ValueError(f"{path}:{number}: cannot parse '{line.rstrip()}'")
    for post in posted:
        post.settings = settings.get(post.cookie)
    return keys, channels, posted


def sci_of(tag):
    """SCI field of a SecTAG as an integer."""
    return int.from_bytes(bytes(tag.SCI), "big")


def decrypt(packet, post, keys, channels):
    """Return the plaintext frame, or None when the ICV does not verify."""
    key = keys.get((post.sc, post.an))
    channel = post.settings or channels.get(post.sc)
    if key is None or channel is None:
        return None
    tag = packet[MACsec]
    sci = sci_of(tag) if tag.SC else channel.sci
    xpn = bool(key.suite & 2)
    sa = MACsecSA(sci=sci, an=post.an, pn=post.pn, key=key.key, icvlen=16,
                  encrypt=bool(tag.E), send_sci=bool(tag.SC), xpn_en=xpn,
                  ssci=key.ssci if xpn else None, salt=key.salt if xpn else None)
    header = 20 + (8 if tag.SC else 0)
    assoclen = None
    if tag.E:
        # An offset past the user data leaves nothing encrypted; the ICV is never AAD
        assoclen = min(header + channel.offset, len(bytes(packet)) - 16)
    try:
        plain = sa.decrypt(packet, assoclen=assoclen)
    except InvalidTag:
        return None
    # Rebuild the frame from bytes, so that no layer is re-parsed
    return bytes(packet)[:12] + plain[MACsec].type.to_bytes(2, "big") + bytes(plain[MACsec].payload)


def check_tags(packet, post, channels):
    """SecTAG fields against the SC settings."""
    problems = []
    tag = packet[MACsec]
    channel = post.settings or channels[post.sc]
    # IEEE Std 802.1AE, 9.5: with ES set, SC is clear
    if tag.ES and tag.SC:
        problems.append("SC and ES both set")
    if channel.end_station is not None and bool(tag.ES) != channel.end_station:
        problems.append(f"ES bit {tag.ES}, ES set to {int(channel.end_station)}")
    if channel.scb is not None and bool(tag.SCB) != channel.scb:
        problems.append(f"SCB bit {tag.SCB}, SCB set to {int(channel.scb)}")
    if bool(tag.SC) != channel.include_sci:
        problems.append(f"SC bit {tag.SC}, SC set to {int(channel.include_sci)}")
    if bool(tag.E) != channel.confidentiality or bool(tag.C) != channel.confidentiality:
        problems.append(f"E {tag.E} C {tag.C} for confidentiality {int(channel.confidentiality)}")
    if tag.AN != post.an:
        problems.append(f"AN {tag.AN}, completion says {post.an}")
    if tag.PN != post.pn & 0xFFFFFFFF:
        problems.append(f"PN {tag.PN:#x}, completion says {post.pn:#x}")
    if tag.SC:
        sci = sci_of(tag)
        if sci != channel.sci:
            problems.append(f"SCI {sci:#x}, configured {channel.sci:#x}")
    return problems


# Turn off the PRP trailer heuristic, which can take the random bytes after a PTP message for a
# PRP trailer and then report the frame as malformed. The product sends no PRP trailers, and
# every byte after the message is compared with the posted frame above. tshark fails on an
# unknown name, so the option cannot lapse silently.
TSHARK_HEURISTICS_OFF = ["--disable-heuristic", "prp_eth"]


def tshark_fields(pcap, fields):
    command = ["tshark", "-r", pcap] + TSHARK_HEURISTICS_OFF + ["-T", "fields", "-E", "separator=|"]
    for field in fields:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"tshark failed on {pcap}: {result.stderr.strip()}")
    return [line.split("|") for line in result.stdout.splitlines()]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pcap", required=True)
    parser.add_argument("--expect", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    failures = []
    keys, channels, posted = read_expect(args.expect)
    packets = rdpcap(args.pcap)
    sent = [post for post in posted if post.status == 0 and post.frame is not None]
    print(f"tx_check: {len(packets)} captured frames, {len(sent)} sent frames expected", flush=True)

    plain_packets = []
    expect_macsec = []
    for index, packet in enumerate(packets):
        # Compare the captured bytes, because scapy rebuilds some layers (IGMP gains an option)
        raw = bytes(packet.original)
        if packet.haslayer(MACsec):
            tag = packet[MACsec]
            candidates = [post for post in sent if post.macsec and not post.matched
                          and post.an == tag.AN and post.pn & 0xFFFFFFFF == tag.PN]
            found = None
            for post in candidates:
                frame = decrypt(packet, post, keys, channels)
                if frame is not None:
                    found = (post, frame)
                    break
            if found is None:
                failures.append(f"frame {index}: AN {tag.AN} PN {tag.PN:#x} does not decrypt under "
                                f"any posted SA ({len(candidates)} candidates)")
                continue
            post, frame = found
            post.matched = True
            for problem in check_tags(packet, post, channels):
                failures.append(f"frame {index} (cookie {post.cookie}): {problem}")
            if frame != post.frame:
                failures.append(f"frame {index} (cookie {post.cookie}): decrypted frame differs from "
                                f"the posted frame ({len(frame)} and {len(post.frame)} bytes)")
            plain_packets.append(frame)
            expect_macsec.append(True)
        else:
            match = [post for post in sent if not post.macsec and not post.matched
                     and post.frame == raw]
            if not match:
                failures.append(f"frame {index}: plain frame of {len(raw)} bytes matches no posted frame")
                continue
            match[0].matched = True
            plain_packets.append(raw)
            expect_macsec.append(False)

    for post in sent:
        if not post.matched:
            failures.append(f"cookie {post.cookie} (class {post.cls}, SC {post.sc}) is not in the capture")

    # Decode the capture and the decrypted frames with tshark
    if shutil.which("tshark") is None:
        failures.append("tshark is not installed")
    elif packets:
        plain_pcap = f"{args.out}/tx_plain.pcap"
        with PcapWriter(plain_pcap, linktype=1, sync=True) as writer:
            for frame in plain_packets:
                writer.write(frame)
        rows = tshark_fields(args.pcap, ["frame.protocols", "_ws.malformed", "_ws.expert.severity"])
        if len(rows) != len(packets):
            failures.append(f"tshark decoded {len(rows)} of {len(packets)} captured frames")
        macsec_rows = [row for row in rows]
        for index, row in enumerate(macsec_rows):
            protocols = row[0].split(":")
            if len(row) > 1 and row[1]:
                failures.append(f"frame {index}: tshark reports a malformed frame ({row[0]})")
            if index < len(expect_macsec) and expect_macsec[index] and "macsec" not in protocols:
                failures.append(f"frame {index}: tshark does not decode MACsec ({row[0]})")
        rows = tshark_fields(plain_pcap, ["frame.protocols", "_ws.malformed"])
        if len(rows) != len(plain_packets):
            failures.append(f"tshark decoded {len(rows)} of {len(plain_packets)} decrypted frames")
        for index, (row, packet) in enumerate(zip(rows, plain_packets)):
            protocols = row[0].split(":")
            raw = bytes(packet)
            ethertype = int.from_bytes(raw[12:14], "big")
            if len(row) > 1 and row[1]:
                failures.append(f"decrypted frame {index}: tshark reports a malformed frame ({row[0]})")
            if ethertype == VLAN_TYPE:
                if "vlan" not in protocols:
                    failures.append(f"decrypted frame {index}: no VLAN decode ({row[0]})")
                ethertype = int.from_bytes(raw[16:18], "big")
            if ethertype == PTP_TYPE and "ptp" not in protocols:
                failures.append(f"decrypted frame {index}: no PTP decode ({row[0]})")
        print(f"tx_check: tshark decoded {len(packets)} captured and {len(plain_packets)} "
              f"decrypted frames", flush=True)

    for failure in failures:
        print(f"tx_check: FAIL {failure}", flush=True)
    if failures:
        print(f"tx_check: {len(failures)} failures", flush=True)
        return 1
    print(f"tx_check: all {len(sent)} frames decrypted and matched", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
