#!/usr/bin/env python3
"""Write the receive stimulus of the top-level tests, MACsec frames encrypted with scapy.

Every suite goes through scapy's MACsec layer (scapy.contrib.macsec), which takes the SSCI and
salt of the XPN suites and runs AES-GCM from the cryptography package. A frame without an SCI
carries ES = 1, so its SCI is the source MAC address followed by port 1 (IEEE Std 802.1AE-2018,
9.9). Output lines, one item each:

  key   SC AN SUITE KEY(64 hex, a 128-bit key left-aligned) SSCI SALT INIT_PN
  rxsc  SC SCI OFFSET (0, 1 or 2 for a confidentiality offset of 0, 30 or 50 bytes)
  frame SC AN PN_LOW SENDER_PN TAGGED C E ICV_INTACT RING PLAIN WIRE

PLAIN is the frame that is delivered and WIRE the frame on the wire, both without FCS. SC is -1
for a frame whose SCI matches no receive SC.
"""

import argparse
import os
import random
import sys

from scapy.all import Ether, Raw
from scapy.contrib.macsec import MACsec, MACsecSA

THROUGHPUT_SHORT = 400
THROUGHPUT_RANDOM = 120

# Groups of rx_min_gap, each of one SC: suite, SCI, confidentiality and offset (the testbench
# uses the same order and count)
MIN_GAP_GROUPS = ((0, True, True, 0), (1, True, True, 0), (0, False, True, 0),
                  (2, False, True, 0), (3, True, True, 0), (1, False, True, 30),
                  (2, True, True, 50), (0, False, False, 0))
MIN_GAP_FRAMES = 600

CASES = ("macsec_bidir", "throughput", "b2b_sc_an", "ghash_density", "rx_replay",
         "rx_xpn_window_edge", "rx_replay_bad_icv", "counters_same_sa", "rx_soft_reset_macsec",
         "rx_sc0_es0", "rx_min_gap", "rx_soft_reset_read")

# Rounds of rx_soft_reset_macsec: frames before the reset, the frame whose end it follows, and
# frames after it (the testbench uses the same counts)
SOFT_RESET_ROUNDS = 6
SOFT_RESET_BEFORE = 2
SOFT_RESET_AFTER = 5

# Trials of rx_soft_reset_read, frames in each, and frames after the last trial
READ_RESET_TRIALS = 32
READ_RESET_PER_TRIAL = 8
READ_RESET_FINAL = 16


class SecureAssociation:
    def __init__(self, rng, sc, an, suite, include_sci=True, confidentiality=True, offset=0,
                 init_pn=1, end_station=None):
        self.sc = sc
        self.an = an
        self.suite = suite
        self.key = bytes(rng.getrandbits(8) for _ in range(32 if suite & 1 else 16))
        self.ssci = rng.getrandbits(32)
        self.salt = bytes(rng.getrandbits(8) for _ in range(12))
        self.include_sci = include_sci
        self.confidentiality = confidentiality
        self.offset = offset
        self.init_pn = init_pn
        self.mac = bytes([0x02, 0x00, 0x5E, 0x10, sc, 0x01])
        # Explicit SCIs are unique per SC, implicit ones come from the source MAC
        self.sci = (int.from_bytes(self.mac, "big") << 16) | 1
        # ES of a SecTAG without an SCI, 1 unless the SCI is left to the receiver's choice
        self.end_station = not include_sci if end_station is None else end_station

    def key_line(self):
        key = self.key.hex().ljust(64, "0")
        return (f"key {self.sc} {self.an} {self.suite} {key} {self.ssci:08x} "
                f"{self.salt.hex()} {self.init_pn:016x}")


def make_frame(rng, length, pcp=None, ptp=False, mac=None):
    frame = bytearray([0x02, 0x10, 0x20, 0x30, 0x40, 0x50])
    frame += mac if mac else bytes([0x02, 0x00, 0x5E, 0x10, 0x0F, 0x01])
    if pcp is not None:
        frame += bytes([0x81, 0x00, (pcp << 5) & 0xE0, 0x64])
    if ptp:
        # A whole 44-byte Sync message, so the frame decodes
        frame += bytes([0x88, 0xF7, 0x00, 0x02, 0x00, 0x2C]) + bytes(40)
    else:
        frame += bytes([0x08, 0x00, 0x45, 0x00])
    while len(frame) < length:
        frame.append(rng.getrandbits(8))
    return bytes(frame[:max(length, 14 + (4 if pcp is not None else 0) + (46 if ptp else 0))])


def ring_of(frame):
    ethertype = int.from_bytes(frame[12:14], "big")
    if ethertype == 0x88F7:
        return 0
    if ethertype == 0x8100:
        if int.from_bytes(frame[16:18], "big") == 0x88F7:
            return 0
        return (frame[14] >> 5) % 4
    return 0


def protect(sa, frame, pn, corrupt_icv=False):
    """Return the MACsec frame for a plaintext frame."""
    xpn = bool(sa.suite & 2)
    scapy_sa = MACsecSA(sci=sa.sci, an=sa.an, pn=pn, key=sa.key, icvlen=16,
                        encrypt=sa.confidentiality, send_sci=sa.include_sci, xpn_en=xpn,
                        ssci=sa.ssci if xpn else None, salt=sa.salt if xpn else None)
    # Keep the payload raw, so that scapy never re-parses or pads it
    packet = scapy_sa.encap(Ether(frame[:14]) / Raw(frame[14:]))
    if sa.end_station:
        packet[MACsec].ES = 1
    header = 20 + (8 if sa.include_sci else 0)
    assoclen = header + sa.offset if sa.confidentiality else None
    wire = bytearray(bytes(scapy_sa.encrypt(packet, assoclen=assoclen)))
    if corrupt_icv:
        wire[-1] ^= 0x01
    return bytes(wire)


class Writer:
    def __init__(self, name):
        self.name = name
        self.lines = []
        self.sas = []

    def add_sa(self, sa):
        self.sas.append(sa)

    def frame(self, sa, frame, pn, corrupt_icv=False, sc=None):
        wire = protect(sa, frame, pn, corrupt_icv)
        sc = sa.sc if sc is None else sc
        c_bit = e_bit = int(sa.confidentiality)
        self.lines.append(f"frame {sc} {sa.an} {pn & 0xFFFFFFFF:08x} {pn:016x} 1 {c_bit} {e_bit} "
                          f"{int(not corrupt_icv)} {ring_of(frame)} {frame.hex()} {wire.hex()}")

    def untagged(self, frame):
        self.lines.append(f"frame -1 0 00000000 0000000000000000 0 0 0 1 {ring_of(frame)} "
                          f"{frame.hex()} {frame.hex()}")

    def write(self, folder, command):
        path = os.path.join(folder, f"{self.name}.stim")
        with open(path, "w") as handle:
            handle.write(f"# generated by {command}, do not edit\n")
            seen = set()
            for sa in self.sas:
                if sa.sc >= 0:
                    handle.write(sa.key_line() + "\n")
                    if sa.sc not in seen:
                        offset_code = {0: 0, 30: 1, 50: 2}[sa.offset]
                        handle.write(f"rxsc {sa.sc} {sa.sci:016x} {offset_code}\n")
                        seen.add(sa.sc)
            for line in self.lines:
                handle.write(line + "\n")
        print(f"gen_rx_stim: {path}: {len(self.sas)} SAs, {len(self.lines)} frames", flush=True)


def random_length(rng, low=60, high=1996):
    pick = rng.randrange(10)
    if pick == 0:
        return low
    if pick == 1:
        return high
    return rng.randint(low, high)


def case_macsec_bidir(rng):
    out = Writer("macsec_bidir")
    modes = [(True, 0), (True, 30), (True, 50), (False, 0)]
    sas = []
    for sc in range(8):
        confidentiality, offset = modes[sc % 4]
        suite = sc % 4
        # The XPN SAs start just below a 2^32 boundary and cross it
        init_pn = 0x2FFFFFFF0 if suite & 2 else 1
        sa = SecureAssociation(rng, sc, sc % 4, suite, include_sci=sc < 4 or sc == 6,
                               confidentiality=confidentiality, offset=offset, init_pn=init_pn)
        sa.next_pn = init_pn
        out.add_sa(sa)
        sas.append(sa)
    for index in range(64):
        sa = sas[index % 8] if index < 16 else rng.choice(sas)
        pcp = rng.randrange(8) if index % 3 == 0 else None
        frame = make_frame(rng, random_length(rng), pcp, index % 5 == 0, sa.mac)
        out.frame(sa, frame, sa.next_pn)
        sa.next_pn += 1
    return out


def case_throughput(rng):
    out = Writer("throughput")
    sas = [SecureAssociation(rng, sc, 0, sc % 4) for sc in range(4)]
    for sa in sas:
        sa.next_pn = 1
        out.add_sa(sa)
    # Short frames first, then random lengths; the testbench splits them at THROUGHPUT_SHORT
    for index in range(THROUGHPUT_SHORT + THROUGHPUT_RANDOM):
        sa = sas[index % 4]
        length = 60 if index < THROUGHPUT_SHORT else random_length(rng)
        frame = make_frame(rng, length, index % 4, False, sa.mac)
        out.frame(sa, frame, sa.next_pn)
        sa.next_pn += 1
    return out


def case_b2b_sc_an(rng):
    out = Writer("b2b_sc_an")
    sas = [SecureAssociation(rng, sc, 1, sc, include_sci=sc % 2 == 0) for sc in range(4)]
    switched = SecureAssociation(rng, 3, 2, 3, include_sci=False)
    for sa in sas + [switched]:
        sa.next_pn = 1
        out.add_sa(sa)
    for index in range(48):
        sc = index % 4
        sa = sas[sc]
        if sc == 3 and index >= 24:
            sa = switched
        frame = make_frame(rng, 60 if index % 2 == 0 else 996, None, False, sa.mac)
        out.frame(sa, frame, sa.next_pn)
        sa.next_pn += 1
    return out


def case_ghash_density(rng):
    out = Writer("ghash_density")
    sas = [
        SecureAssociation(rng, 0, 0, 0, include_sci=False, offset=30),
        SecureAssociation(rng, 1, 0, 1, include_sci=True, offset=30),
        SecureAssociation(rng, 2, 0, 2, include_sci=False, offset=0),
        SecureAssociation(rng, 3, 0, 3, include_sci=True, offset=50),
    ]
    for sa in sas:
        sa.next_pn = 1
        out.add_sa(sa)
    lengths = [60, 75, 76, 252, 60, 75, 76, 1996]
    for index in range(64):
        sa = sas[(index // 8) % 4]
        frame = make_frame(rng, lengths[index % 8], None, False, sa.mac)
        out.frame(sa, frame, sa.next_pn)
        sa.next_pn += 1
    return out


def case_rx_replay(rng):
    out = Writer("rx_replay")
    strict_sa = SecureAssociation(rng, 0, 0, 0)
    integrity_sa = SecureAssociation(rng, 1, 1, 1, confidentiality=False)
    xpn_sa = SecureAssociation(rng, 2, 2, 2, init_pn=0x1FFFFFFF0)
    stranger_c = SecureAssociation(rng, 9, 0, 0)
    stranger_i = SecureAssociation(rng, 10, 0, 0, confidentiality=False)
    for sa in (strict_sa, integrity_sa, xpn_sa):
        out.add_sa(sa)

    def frame_for(sa, length=100):
        return make_frame(rng, length, None, False, sa.mac)

    # Replay below the window, with a good and a bad ICV, then a bad ICV in the window
    out.frame(strict_sa, frame_for(strict_sa), 1000)
    out.frame(strict_sa, frame_for(strict_sa), 500)
    out.frame(strict_sa, frame_for(strict_sa), 500, corrupt_icv=True)
    out.frame(strict_sa, frame_for(strict_sa), 1001, corrupt_icv=True)
    out.frame(strict_sa, frame_for(strict_sa, 64), 1002)
    # Integrity only, so C = 0
    out.frame(integrity_sa, frame_for(integrity_sa), 10)
    out.frame(integrity_sa, frame_for(integrity_sa), 11, corrupt_icv=True)
    out.frame(integrity_sa, frame_for(integrity_sa), 5)
    out.frame(integrity_sa, frame_for(integrity_sa), 12)
    # No receive SC for these SCIs
    out.frame(stranger_c, frame_for(stranger_c), 7, sc=-1)
    out.frame(stranger_i, frame_for(stranger_i), 7, sc=-1)
    out.untagged(make_frame(rng, 80))
    # XPN upper half across the 2^32 boundary, then a frame from the old upper half
    out.frame(xpn_sa, frame_for(xpn_sa), 0x1FFFFFFF5)
    out.frame(xpn_sa, frame_for(xpn_sa), 0x200000003)
    out.frame(xpn_sa, frame_for(xpn_sa), 0x1FFFFFFF8)
    out.frame(xpn_sa, frame_for(xpn_sa), 0x200000004)
    # Offset 50 on a 64-byte frame
    offset_sa = SecureAssociation(rng, 3, 0, 0, offset=50)
    out.add_sa(offset_sa)
    out.frame(offset_sa, frame_for(offset_sa, 60), 1)
    out.frame(offset_sa, frame_for(offset_sa, 60), 2)
    return out


class ReceiverTrack:
    """Next PN of one receive SA as a Strict receiver moves it, to aim frames at the window edge.

    Only the stimulus is planned with it. The testbench model decides every verdict.
    """

    def __init__(self, sa, window):
        self.sa = sa
        self.window = window
        self.next_pn = sa.init_pn

    def lowest(self):
        return max(1, self.next_pn - self.window)

    def recover(self, pn):
        if not self.sa.suite & 2:
            return pn & 0xFFFFFFFF
        lowest = self.lowest()
        upper = lowest >> 32
        if (pn & 0xFFFFFFFF) < (lowest & 0xFFFFFFFF):
            upper += 1
        return (upper << 32) | (pn & 0xFFFFFFFF)

    def send(self, out, rng, pn, corrupt_icv=False):
        recovered = self.recover(pn)
        if not corrupt_icv and recovered == pn and pn >= self.lowest() and pn >= self.next_pn:
            self.next_pn = pn + 1
        frame = make_frame(rng, rng.randint(60, 160), None, False, self.sa.mac)
        out.frame(self.sa, frame, pn, corrupt_icv)


# Replay windows of rx_xpn_window_edge, in the order of its SC groups (the testbench uses the same)
XPN_EDGE_WINDOWS = (0, 1, 1 << 30)


def case_rx_xpn_window_edge(rng):
    """Regenerate with: dv/py/gen_rx_stim.py --seed 1 rx_xpn_window_edge"""
    out = Writer("rx_xpn_window_edge")
    boundary = 2 << 32
    for group, window in enumerate(XPN_EDGE_WINDOWS):
        # SCs 3g and 3g + 1 cross the 2^32 boundaries, SC 3g + 2 runs just below 2^64
        suite = 3 if group == 1 else 2
        encrypted = SecureAssociation(rng, 3 * group, group % 4, suite,
                                      init_pn=boundary - 1 + window)
        integrity = SecureAssociation(rng, 3 * group + 1, (group + 1) % 4, suite ^ 1,
                                      include_sci=False, confidentiality=False,
                                      init_pn=boundary - 1 + window)
        top = SecureAssociation(rng, 3 * group + 2, (group + 2) % 4, suite,
                                init_pn=(1 << 64) - 0x100)
        for sa in (encrypted, integrity, top):
            out.add_sa(sa)

        for sa in (encrypted, integrity):
            track = ReceiverTrack(sa, window)
            # Lowest acceptable PN at 2^33 - 1: one below it, then at it
            track.send(out, rng, track.lowest() - 1)
            track.send(out, rng, track.lowest())
            # Move the lowest acceptable PN onto 2^33
            while track.lowest() < boundary:
                track.send(out, rng, track.next_pn)
            track.send(out, rng, track.lowest() - 1)
            track.send(out, rng, track.lowest())
            track.send(out, rng, track.lowest(), corrupt_icv=True)
            # Half way up, then to where the window straddles 3 x 2^32
            track.send(out, rng, boundary + (1 << 31))
            track.send(out, rng, (3 << 32) + window // 2 - 1)
            track.send(out, rng, track.lowest() - 1)
            track.send(out, rng, track.lowest())
            track.send(out, rng, (3 << 32) - 1)
            track.send(out, rng, 3 << 32)
            track.send(out, rng, track.next_pn)
            track.send(out, rng, track.lowest() - 1)

        # Upper half 2^32 - 1: one below the lowest acceptable PN recovers beyond 2^64 - 1
        track = ReceiverTrack(top, window)
        track.send(out, rng, track.lowest() - 1)
        track.send(out, rng, track.lowest())
        track.send(out, rng, track.next_pn)
        track.send(out, rng, 0xFFFFFFFF_00000010)
        track.send(out, rng, track.lowest())
    return out


# Replay windows of rx_replay_bad_icv; the frames are placed for the second one
REPLAY_BAD_ICV_WINDOWS = (0, 16)


def case_rx_replay_bad_icv(rng):
    """Regenerate with: dv/py/gen_rx_stim.py --seed 1 rx_replay_bad_icv"""
    out = Writer("rx_replay_bad_icv")
    window = REPLAY_BAD_ICV_WINDOWS[-1]
    sas = [
        SecureAssociation(rng, 0, 0, 0, init_pn=1),
        SecureAssociation(rng, 1, 1, 1, include_sci=False, confidentiality=False, init_pn=1),
        SecureAssociation(rng, 2, 2, 2, init_pn=0x1FFFFFF90),
        SecureAssociation(rng, 3, 3, 3, include_sci=False, confidentiality=False,
                          init_pn=0x1FFFFFF90),
    ]
    for sa in sas:
        out.add_sa(sa)
    for sa in sas:
        track = ReceiverTrack(sa, window)
        base = sa.init_pn - 1
        track.send(out, rng, base + 100)
        # Replayed inside the window, with a good and a bad ICV
        track.send(out, rng, base + 100)
        track.send(out, rng, base + 100, corrupt_icv=True)
        # Out of the window, with a bad and a good ICV
        track.send(out, rng, base + 50, corrupt_icv=True)
        track.send(out, rng, base + 50)
        # At the window edge
        edge = track.lowest()
        track.send(out, rng, edge - 1, corrupt_icv=True)
        track.send(out, rng, edge - 1)
        track.send(out, rng, edge, corrupt_icv=True)
        track.send(out, rng, edge)
        track.send(out, rng, base + 101)
        # The frame just accepted, replayed with a bad ICV
        track.send(out, rng, base + 101, corrupt_icv=True)
        track.send(out, rng, base + 102)
    return out


def case_counters_same_sa(rng):
    """Regenerate with: dv/py/gen_rx_stim.py --seed 1 counters_same_sa"""
    out = Writer("counters_same_sa")
    sa = SecureAssociation(rng, 5, 2, 1)
    out.add_sa(sa)
    # Back-to-back shortest frames of one SA, so every frame updates the same counters
    for pn in range(1, 301):
        out.frame(sa, make_frame(rng, 60, None, False, sa.mac), pn)
    return out


def case_rx_soft_reset_macsec(rng):
    """Regenerate with: dv/py/gen_rx_stim.py --seed 1 rx_soft_reset_macsec"""
    out = Writer("rx_soft_reset_macsec")
    sas = [
        SecureAssociation(rng, 0, 0, 0, offset=0),
        SecureAssociation(rng, 1, 1, 3, include_sci=False, offset=30),
        SecureAssociation(rng, 2, 2, 1, offset=50),
    ]
    for sa in sas:
        sa.next_pn = sa.init_pn
        out.add_sa(sa)
    per_round = SOFT_RESET_BEFORE + 1 + SOFT_RESET_AFTER
    for index in range(SOFT_RESET_ROUNDS * per_round):
        place = index % per_round
        sa = sas[index % 3]
        if place == SOFT_RESET_BEFORE:
            # The frame that the reset follows is long enough to place the write before its end
            length = rng.randint(400, 1500)
        elif place == SOFT_RESET_BEFORE + 1:
            length = 60
        else:
            length = random_length(rng)
        frame = make_frame(rng, length, rng.randrange(8) if index % 4 == 1 else None, False,
                           sa.mac)
        out.frame(sa, frame, sa.next_pn)
        sa.next_pn += 1
    return out


def case_rx_sc0_es0(rng):
    """Regenerate with: dv/py/gen_rx_stim.py --seed 1 rx_sc0_es0

    Receive SCs 0, 1 and 2 have SAs on AN 1. Frames without an SCI and with ES = 0 come from the
    source address of SC 2's SCI and are protected under the SC that the testbench enables as the
    lowest one: SC 0 in the first part and SC 1 in the second. Frames with SC 2's explicit SCI
    come between them.
    """
    out = Writer("rx_sc0_es0")
    lowest = [
        SecureAssociation(rng, 0, 1, 0, include_sci=False, end_station=False),
        SecureAssociation(rng, 1, 1, 1, include_sci=False, end_station=False, offset=30),
    ]
    higher = SecureAssociation(rng, 2, 1, 0)
    for sa in lowest + [higher]:
        sa.next_pn = sa.init_pn
        out.add_sa(sa)
    for part, sa in enumerate(lowest):
        for index in range(8):
            if index % 4 == 3:
                frame = make_frame(rng, random_length(rng), None, False, higher.mac)
                out.frame(higher, frame, higher.next_pn)
                higher.next_pn += 1
                continue
            length = 60 if index == 0 else random_length(rng)
            frame = make_frame(rng, length, rng.randrange(8) if index % 2 else None, False,
                               higher.mac)
            out.frame(sa, frame, sa.next_pn)
            sa.next_pn += 1
    return out


def case_rx_min_gap(rng):
    """Regenerate with: dv/py/gen_rx_stim.py --seed 1 rx_min_gap

    Shortest MACsec frames of one SC per group, 60 bytes on the wire (64 with the FCS), to be sent
    back to back at the minimum gap. The plain frame is what remains after the SecTAG and ICV.
    """
    out = Writer("rx_min_gap")
    for sc, (suite, include_sci, confidentiality, offset) in enumerate(MIN_GAP_GROUPS):
        sa = SecureAssociation(rng, sc, sc % 4, suite, include_sci=include_sci,
                               confidentiality=confidentiality, offset=offset)
        out.add_sa(sa)
        plain_length = 60 - 16 - 8 - (8 if include_sci else 0)
        for pn in range(1, MIN_GAP_FRAMES + 1):
            out.frame(sa, make_frame(rng, plain_length, None, False, sa.mac), pn)
    return out


def case_rx_soft_reset_read(rng):
    """Regenerate with: dv/py/gen_rx_stim.py --seed 1 rx_soft_reset_read

    One receive SC with an explicit SCI sends untagged frames of 60 to 400 bytes, four in five of
    them encrypted, in PN order.
    """
    out = Writer("rx_soft_reset_read")
    sa = SecureAssociation(rng, 0, 0, 0)
    out.add_sa(sa)
    count = READ_RESET_TRIALS * READ_RESET_PER_TRIAL + READ_RESET_FINAL
    for pn in range(1, count + 1):
        sa.confidentiality = rng.randrange(5) != 0
        out.frame(sa, make_frame(rng, rng.randint(60, 400), None, False, sa.mac), pn)
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--out", default="dv/tests/cases/top")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("cases", nargs="*", default=list(CASES))
    args = parser.parse_args()
    for name in args.cases:
        if name not in CASES:
            print(f"gen_rx_stim: unknown case {name}", file=sys.stderr)
            return 1
        rng = random.Random(f"{args.seed}-{name}")
        writer = globals()[f"case_{name}"](rng)
        writer.write(args.out, f"dv/py/gen_rx_stim.py --seed {args.seed} {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
