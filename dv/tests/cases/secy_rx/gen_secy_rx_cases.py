#!/usr/bin/env python3
"""Receive SecY stimulus and expected records for the ul_secy_rx testbench.

Every frame is protected with the cryptography package's AESGCM. The scapy
MACsec layer has no confidentiality offset and no integrity-only frames with a
ciphertext offset, so one code path covers all four suites and all offsets.
Expected verdicts come from a one-frame-at-a-time model of the 802.1AE
receive rules written here from the standard, not from the RTL.
"""

import random
import sys

from cryptography.hazmat.primitives.ciphers.aead import AESGCM

SUITE_128, SUITE_256, SUITE_XPN_128, SUITE_XPN_256 = 0, 1, 2, 3
DISABLED, CHECK, STRICT = 0, 1, 2
V = dict(OK=0, UNCHECKED=1, DELAYED=2, LATE=3, INVALID=4, NOT_VALID=5, NO_SA=6,
         UNUSED_SA=7, NOT_USING_SA=8, UNTAGGED=9, NO_TAG=10, BAD_TAG=11)
OFFSETS = {0: 0, 1: 30, 2: 50}
RX_SLOT_BASE = 32
LAST_XPN = 2**64 - 1


class Sa:
    def __init__(self, rng, sc, an, suite):
        self.slot = RX_SLOT_BASE + 4 * sc + an
        self.suite = suite
        self.key = rng.randbytes(32 if suite in (SUITE_256, SUITE_XPN_256) else 16)
        self.ssci = rng.getrandbits(32)
        self.salt = rng.getrandbits(96)
        self.in_use = True
        self.generation = 0
        self.next_pn = 1

    def xpn(self):
        return self.suite in (SUITE_XPN_128, SUITE_XPN_256)

    def iv(self, sci, pn):
        if self.xpn():
            return (((self.ssci << 64) | pn) ^ self.salt).to_bytes(12, "big")
        return sci.to_bytes(8, "big") + (pn & 0xFFFFFFFF).to_bytes(4, "big")


def recover(lowest, lower):
    upper = lowest >> 32
    if lower < (lowest & 0xFFFFFFFF):
        upper += 1
    return (upper << 32) | lower


class Model:
    def __init__(self, out):
        self.out = out
        self.sas = {}
        self.scs = {}
        self.validate = STRICT
        self.replay_protect = 1
        self.window = 0
        self.last_next = 0

    def emit(self, line):
        self.out.append(line)

    def set_cfg(self, validate, replay_protect, window):
        self.validate, self.replay_protect, self.window = validate, replay_protect, window
        self.emit(f"C {validate} {replay_protect} {window}")

    def add_sc(self, sc, sci, offset):
        self.scs[sc] = (sci, offset)
        self.emit(f"S {sc} 1 {sci:016x} {offset}")

    def disable_sc(self, sc):
        sci, offset = self.scs[sc]
        self.emit(f"S {sc} 0 {sci:016x} {offset}")

    def install(self, sa, next_pn=1):
        sa.next_pn = next_pn
        self.sas[sa.slot] = sa
        key_field = (bytes(16) if len(sa.key) == 16 else b"") + sa.key
        self.emit(f"K {sa.slot} {sa.suite} {key_field.hex()} {sa.ssci:08x} {sa.salt:024x} "
                  f"{next_pn:016x} {int(sa.in_use)} {sa.generation}")

    # Next PN readback once every frame so far has committed, low 64 bits
    def check_pn(self, sa):
        self.emit(f"P {sa.slot} {sa.next_pn & LAST_XPN:016x}")

    def table(self, sa, in_use, generation):
        sa.in_use, sa.generation = in_use, generation
        self.emit(f"A {sa.slot} {int(in_use)} {sa.suite} {generation}")

    # Frame builder
    def frame(self, sa, sc, an, pn, length, rng, sci_mode="explicit", encrypt=True,
              bad_icv=False, sender_key=None, stale=False, ethertype=None, parse_next=0,
              foreign_sci=None, src=None):
        # A zero PN field is malformed, so the lower half is never zero here
        if pn & 0xFFFFFFFF == 0:
            pn += 1
        sci, offset_code = self.scs[sc]
        offset = OFFSETS[offset_code]
        # An SCI that no receive SC holds takes the unknown-SCI rule
        if foreign_sci is not None:
            sci = foreign_sci
        da = rng.randbytes(6)
        # sci_mode "none" sends neither SC nor ES, so the frame belongs to the lowest enabled SC
        if sci_mode == "implicit_es":
            src = sci.to_bytes(8, "big")[:6]
        elif src is None:
            src = rng.randbytes(6)
        with_sci = sci_mode == "explicit"
        tci = (0x20 if with_sci else 0) | (0x40 if sci_mode == "implicit_es" else 0)
        tci |= 0x0C if encrypt else 0
        sectag_len = 16 if with_sci else 8
        secure_len = length - 12 - sectag_len - 16
        plain = rng.randbytes(secure_len)
        if ethertype is not None:
            plain = ethertype.to_bytes(2, "big") + plain[2:]
        short_length = secure_len if secure_len < 48 else 0
        sectag = bytes([0x88, 0xE5, tci | an, short_length]) + (pn & 0xFFFFFFFF).to_bytes(4, "big")
        if with_sci:
            sectag += sci.to_bytes(8, "big")
        header = da + src + sectag
        key_sa = sender_key or sa
        gcm = AESGCM(key_sa.key)
        iv = key_sa.iv(sci, pn)
        if encrypt:
            clear = plain[:min(offset, len(plain))]
            secret = plain[len(clear):]
            sealed = gcm.encrypt(iv, secret, header + clear)
            body = clear + sealed[:-16]
        else:
            sealed = gcm.encrypt(iv, b"", header + plain)
            body = plain
        icv = bytearray(sealed[-16:])
        if bad_icv:
            icv[5] ^= 0x40
        wire = header + body + bytes(icv)
        assert len(wire) == length
        delivered = da + src + plain
        # parse_next=None: the frame was parsed before the previous frame committed, so the
        # nextPN in force before that frame gave the PN for the IV
        prior = self.last_next if parse_next is None else None
        self.last_next = sa.next_pn
        # Only a frame of a known SC whose SA is in use when it is parsed needs the engine, and
        # then with the key slot of that SA; the replay and ICV rules are applied after it
        if foreign_sci is None and sa.in_use and self.validate != DISABLED:
            self.emit(f"G {RX_SLOT_BASE + 4 * sc + an}")
        verdict, discard = self.receive(sa, sc, an, pn, encrypt, bad_icv or sender_key is not None,
                                        stale, prior, foreign_sci is None)
        self.emit(f"F {len(wire)} {wire.hex()}")
        self.emit(f"E {verdict} {discard} {len(delivered)} {delivered.hex() if not discard else '-'}")

    def plain_frame(self, length, rng, ethertype=0x0800):
        data = rng.randbytes(12) + ethertype.to_bytes(2, "big") + rng.randbytes(length - 14)
        strict = self.validate == STRICT
        self.emit(f"F {length} {data.hex()}")
        self.emit(f"E {V['NO_TAG'] if strict else V['UNTAGGED']} {int(strict)} {length} "
                  f"{data.hex() if not strict else '-'}")

    # 802.1AE receive rules for one frame, in arrival order
    def receive(self, sa, sc, an, pn, encrypt, icv_bad, stale, parse_next=None, sc_known=True):
        c_bit = encrypt
        strict = self.validate == STRICT
        if not sc_known:
            return V["NO_SA"], int(strict or c_bit)
        if sa is None or not sa.in_use or stale:
            return (V["NOT_USING_SA"], 1) if (strict or c_bit) else (V["UNUSED_SA"], 0)
        if self.validate == DISABLED:
            return (V["NOT_VALID"], 1) if c_bit else (V["UNCHECKED"], 0)
        lowest = max(sa.next_pn - self.window, 1)
        if sa.xpn():
            full = recover(lowest, pn & 0xFFFFFFFF)
            if parse_next is not None:
                parsed = recover(max(parse_next - self.window, 1), pn & 0xFFFFFFFF)
                if parsed & LAST_XPN != full & LAST_XPN:
                    icv_bad = True
        else:
            full = pn & 0xFFFFFFFF
        # A recovered PN past 2^64 - 1 is Late with replay protection, and without it the
        # upper half wraps to zero in the IV
        replay = self.replay_protect and self.validate != DISABLED
        if replay and (full < lowest or full > LAST_XPN):
            return V["LATE"], 1
        full &= LAST_XPN
        if full != pn:
            icv_bad = True
        if icv_bad:
            return (V["NOT_VALID"], 1) if (strict or c_bit) else (V["INVALID"], 0)
        if full >= sa.next_pn:
            sa.next_pn = full + 1
        return (V["DELAYED"], 0) if full < lowest else (V["OK"], 0)


def build(seed):
    rng = random.Random(seed)
    lines = []
    model = Model(lines)
    lines.append(f"# generated by gen_secy_rx_cases.py, seed {seed}")

    model.set_cfg(STRICT, 1, 0)
    for sc in range(4):
        model.add_sc(sc, rng.getrandbits(64) & ~0xFFFF | 1, sc % 3)
    suites = [SUITE_128, SUITE_256, SUITE_XPN_128, SUITE_XPN_256]
    sas = {}
    for sc in range(4):
        sa = Sa(rng, sc, 1, suites[sc])
        sas[sc] = sa
        model.install(sa, 1 if not sa.xpn() else 0xFFFF_FFF0)

    # Every suite and offset, explicit SCI, lengths 64 to 2,000
    for sc in range(4):
        sa = sas[sc]
        for length in (64, 79, 80, 129, 256, 1000, 2000):
            pn = sa.next_pn + rng.randrange(0, 3)
            model.frame(sa, sc, 1, pn, length, rng)

    # Implicit SCI through the MAC source address, integrity only, plain frames
    model.frame(sas[0], 0, 1, sas[0].next_pn, 100, rng, sci_mode="implicit_es")
    model.frame(sas[1], 1, 1, sas[1].next_pn, 90, rng, encrypt=False)
    model.plain_frame(64, rng)
    model.frame(sas[0], 0, 1, sas[0].next_pn, 120, rng, ethertype=0x88F7)

    # Bad ICV, replayed and out-of-window frames with bad ICV (Late first)
    model.frame(sas[0], 0, 1, sas[0].next_pn, 200, rng, bad_icv=True)
    model.frame(sas[0], 0, 1, sas[0].next_pn - 2, 200, rng)
    model.frame(sas[0], 0, 1, sas[0].next_pn - 3, 200, rng, bad_icv=True)

    # XPN rollover of the lower half at the window edge
    sa = sas[2]
    for step in range(6):
        model.frame(sa, 2, 1, sa.next_pn + 1, 100, rng)

    # Offset 50 beyond the user data, and exactly at its end, with an explicit SCI
    for length in (92, 93, 110):
        model.frame(sas[2], 2, 1, sas[2].next_pn, length, rng)

    # No SA on AN 2, and an SCI that no SC holds, in Strict and Check
    ghost = Sa(rng, 0, 2, SUITE_128)
    ghost.in_use = False
    stranger = rng.getrandbits(64) | 1
    model.frame(ghost, 0, 2, 5, 100, rng)
    model.frame(sas[0], 0, 1, 5, 100, rng, foreign_sci=stranger)
    model.set_cfg(CHECK, 1, 4)
    model.frame(ghost, 0, 2, 5, 100, rng, encrypt=False)
    model.frame(sas[0], 0, 1, 5, 100, rng, foreign_sci=stranger)
    model.frame(sas[0], 0, 1, 5, 100, rng, encrypt=False, foreign_sci=stranger)
    model.frame(sas[1], 1, 1, sas[1].next_pn, 150, rng, encrypt=False, bad_icv=True)
    model.frame(sas[1], 1, 1, sas[1].next_pn, 150, rng, bad_icv=True)
    model.frame(sas[1], 1, 1, sas[1].next_pn - 3, 150, rng)
    model.plain_frame(80, rng)
    # Disabled: C = 0 unchecked, C = 1 not valid, SA and SCI rules still first
    model.set_cfg(DISABLED, 1, 0)
    model.frame(sas[1], 1, 1, 3, 150, rng, encrypt=False, bad_icv=True)
    model.frame(sas[1], 1, 1, sas[1].next_pn, 150, rng)
    model.frame(ghost, 0, 2, 5, 100, rng, encrypt=False)
    model.frame(ghost, 0, 2, 5, 100, rng)
    model.frame(sas[0], 0, 1, 5, 100, rng, encrypt=False, foreign_sci=stranger)
    model.frame(sas[0], 0, 1, 5, 100, rng, foreign_sci=stranger)
    model.frame(sas[2], 2, 1, sas[2].next_pn, 120, rng)
    model.set_cfg(STRICT, 1, 0)

    # Generation changes while a frame is in flight, once away and back again, so that only
    # a sticky compare sees it (pipeline model counterexample)
    sa = sas[0]
    model.frame(sa, 0, 1, sa.next_pn, 300, rng, stale=True)
    model.table(sa, True, 1)
    model.table(sa, True, 0)
    model.frame(sa, 0, 1, sa.next_pn, 100, rng)
    model.frame(sa, 0, 1, sa.next_pn, 300, rng, stale=True)
    model.table(sa, True, 2)
    model.frame(sa, 0, 1, sa.next_pn, 100, rng)

    # XPN PN jump across the upper-half boundary with the next frame already parsed
    # (pipeline model counterexample): the second frame is refused although a receiver
    # that handles one frame at a time would accept it
    sa = sas[3]
    model.frame(sa, 3, 1, sa.next_pn + 0x10, 100, rng)
    model.set_cfg(STRICT, 1, 0)
    lower = sa.next_pn & 0xFFFFFFFF
    upper = (sa.next_pn >> 32) + 1
    lines.append("B 1")
    model.frame(sa, 3, 1, (upper << 32) | (lower - 1), 60, rng)
    model.frame(sa, 3, 1, (upper << 32) | (lower + 0x100), 60, rng, parse_next=None)
    lines.append("B 0")

    # Back-to-back minimum-size frames at line rate
    lines.append("B 1")
    for i in range(40):
        sc = i % 4
        sa = sas[sc]
        model.frame(sa, sc, 1, sa.next_pn, 60, rng)
    lines.append("B 0")

    # Unknown SCIs whose AN names an SA in use of the lowest SC, close behind and ahead of
    # frames of that SA, so they must still never reach the engine
    for mode in (CHECK, STRICT):
        model.set_cfg(mode, 1, 0)
        lines.append("B 1")
        for i in range(12):
            sa = sas[0]
            if i % 3 == 1:
                model.frame(sa, 0, 1, sa.next_pn, 60 + 8 * (i % 2), rng, encrypt=bool(i % 2),
                            foreign_sci=stranger)
            else:
                model.frame(sa, 0, 1, sa.next_pn, 60 + 20 * (i % 4), rng, encrypt=bool(i % 2))
        lines.append("B 0")

    # Hold the records back at line rate until 200 wait in the queue, then drain it
    model.set_cfg(STRICT, 1, 0)
    lines.append("R 1")
    lines.append("B 1")
    for i in range(200):
        sc = i % 4
        sa = sas[sc]
        model.frame(sa, sc, 1, sa.next_pn, 60 + rng.randrange(0, 3) * 20, rng)
    lines.append("B 0")
    lines.append("R 0")
    for i in range(40):
        sc = i % 4
        sa = sas[sc]
        model.frame(sa, sc, 1, sa.next_pn, rng.randrange(60, 300), rng)
    return lines


def build_reset(seed):
    """Clears of the receive path at fixed distances behind encrypted frames."""
    rng = random.Random(seed)
    lines = []
    model = Model(lines)
    lines.append(f"# generated by gen_secy_rx_cases.py reset, seed {seed}")

    model.set_cfg(STRICT, 1, 0)
    for sc in range(4):
        model.add_sc(sc, rng.getrandbits(64) & ~0xFFFF | 1, sc % 3)
    suites = [SUITE_128, SUITE_256, SUITE_XPN_128, SUITE_XPN_256]
    sas = {}
    for sc in range(4):
        sas[sc] = Sa(rng, sc, 1, suites[sc])
        model.install(sas[sc], 1 if not sas[sc].xpn() else 0xFFFF_FF00)

    # Each clear drops the frames still held with their records, and every later frame,
    # sent from the cycle after the clear on, must come through intact
    for delay in (0, 3, 6, 10, 20, 60):
        lines.append("W")
        lines.append("R 1")
        model.frame(sas[3], 3, 1, sas[3].next_pn, 300, rng)
        model.frame(sas[0], 0, 1, sas[0].next_pn, 1000, rng)
        lines.append(f"X {delay}")
        lines.append("B 1")
        for i in range(4):
            model.frame(sas[1], 1, 1, sas[1].next_pn, 60 + 40 * i, rng)
        lines.append("B 0")
        for length in (64, 200, 1000):
            for sc in range(4):
                model.frame(sas[sc], sc, 1, sas[sc].next_pn, length, rng)

    # A clear in the cycle that decides a valid frame leaves its nextPN as it was
    for sc in (0, 2):
        lines.append("W")
        lines.append("R 1")
        model.frame(sas[sc], sc, 1, sas[sc].next_pn, 200, rng)
        lines.append("Y")
        for length in (64, 300):
            model.frame(sas[sc], sc, 1, sas[sc].next_pn, length, rng)
    return lines


def build_lowest(seed):
    """Frames with neither SC nor ES set, which belong to the lowest enabled SC."""
    rng = random.Random(seed)
    lines = []
    model = Model(lines)
    lines.append(f"# generated by gen_secy_rx_cases.py lowest, seed {seed}")

    model.set_cfg(STRICT, 1, 0)
    src = rng.randbytes(6)
    model.add_sc(0, rng.getrandbits(64) & ~0xFFFF | 7, 0)
    # SC 2 holds the SCI that the source address and port 1 would make
    model.add_sc(2, int.from_bytes(src, "big") << 16 | 1, 1)
    sa0 = Sa(rng, 0, 1, SUITE_128)
    sa2 = Sa(rng, 2, 1, SUITE_256)
    model.install(sa0)
    model.install(sa2)

    # From the address that SC 2 names, still SC 0
    for length in (64, 100, 300, 1000):
        model.frame(sa0, 0, 1, sa0.next_pn, length, rng, sci_mode="none", src=src)
    model.frame(sa0, 0, 1, sa0.next_pn, 120, rng, sci_mode="none", src=src, encrypt=False)
    # ES = 1 from that address takes the implicit SCI, so SC 2
    model.frame(sa2, 2, 1, sa2.next_pn, 200, rng, sci_mode="implicit_es")
    model.frame(sa2, 2, 1, sa2.next_pn, 200, rng)
    lines.append("B 1")
    for i in range(8):
        if i % 2:
            model.frame(sa2, 2, 1, sa2.next_pn, 60, rng, sci_mode="implicit_es")
        else:
            model.frame(sa0, 0, 1, sa0.next_pn, 60, rng, sci_mode="none", src=src)
    lines.append("B 0")

    # With SC 0 off, the lowest enabled SC is 2
    model.disable_sc(0)
    for length in (80, 400):
        model.frame(sa2, 2, 1, sa2.next_pn, length, rng, sci_mode="none")

    # SC 1 on without an SA in use for AN 1 takes such frames, and none reaches the engine
    ghost = Sa(rng, 1, 1, SUITE_128)
    ghost.in_use = False
    model.add_sc(1, rng.getrandbits(64) & ~0xFFFF | 3, 0)
    model.frame(ghost, 1, 1, 9, 100, rng, sci_mode="none")
    model.set_cfg(CHECK, 1, 0)
    model.frame(ghost, 1, 1, 9, 100, rng, sci_mode="none", encrypt=False)

    # Untagged and unknown-SCI frames delivered in Check mode
    model.plain_frame(90, rng)
    model.frame(sa2, 2, 1, 5, 100, rng, encrypt=False, foreign_sci=rng.getrandbits(64) | 1)
    model.disable_sc(1)
    model.frame(sa2, 2, 1, sa2.next_pn, 150, rng, sci_mode="none")
    return lines


def build_wrap(seed):
    """XPN SAs whose next PN reaches 2^64, with window 0 and a nonzero window."""
    rng = random.Random(seed)
    lines = []
    model = Model(lines)
    lines.append(f"# generated by gen_secy_rx_cases.py wrap, seed {seed}")

    model.set_cfg(STRICT, 1, 0)
    model.add_sc(0, rng.getrandbits(64) & ~0xFFFF | 1, 0)
    model.add_sc(1, rng.getrandbits(64) & ~0xFFFF | 1, 2)
    narrow = Sa(rng, 0, 1, SUITE_XPN_128)
    wide = Sa(rng, 1, 2, SUITE_XPN_256)

    # Window 0: the last PN, then replays from far below and just below 2^64
    model.install(narrow, LAST_XPN - 3)
    model.check_pn(narrow)
    model.frame(narrow, 0, 1, LAST_XPN - 3, 100, rng)
    model.frame(narrow, 0, 1, LAST_XPN - 1, 120, rng)
    lines.append("W")
    model.check_pn(narrow)
    model.frame(narrow, 0, 1, LAST_XPN, 140, rng)
    lines.append("W")
    model.check_pn(narrow)
    for pn in (1, 2, 5, (1 << 32) | 5, LAST_XPN - 3, LAST_XPN - 1, LAST_XPN):
        model.frame(narrow, 0, 1, pn, 100, rng)
    model.frame(narrow, 0, 1, 3, 100, rng, bad_icv=True)
    lines.append("W")
    model.check_pn(narrow)

    # Window 16: PNs inside the window below 2^64 are still accepted, none below it
    model.set_cfg(STRICT, 1, 16)
    model.install(wide, LAST_XPN - 40)
    model.frame(wide, 1, 2, LAST_XPN - 40, 100, rng)
    model.frame(wide, 1, 2, LAST_XPN - 20, 100, rng)
    model.frame(wide, 1, 2, LAST_XPN, 200, rng)
    lines.append("W")
    model.check_pn(wide)
    for pn in (LAST_XPN - 5, LAST_XPN - 15, LAST_XPN - 16, LAST_XPN - 20, LAST_XPN, 3, 0x10,
               (5 << 32) | 0xFFFFFFF5, (7 << 32) | 2):
        model.frame(wide, 1, 2, pn, 100, rng)
    lines.append("B 1")
    for pn in (1, LAST_XPN - 1, 4, LAST_XPN - 14, 6):
        model.frame(wide, 1, 2, pn, 60, rng)
    lines.append("B 0")
    model.set_cfg(CHECK, 1, 16)
    model.frame(wide, 1, 2, LAST_XPN - 2, 100, rng, bad_icv=True)
    model.frame(wide, 1, 2, 9, 100, rng, bad_icv=True)
    model.frame(wide, 1, 2, 9, 100, rng, encrypt=False)
    lines.append("W")
    model.check_pn(wide)
    model.check_pn(narrow)

    # Without replay protection the upper half wraps, so an old small PN is only Delayed
    model.set_cfg(CHECK, 0, 16)
    model.frame(wide, 1, 2, 3, 100, rng)
    model.frame(wide, 1, 2, LAST_XPN - 30, 100, rng)
    model.frame(wide, 1, 2, LAST_XPN - 8, 100, rng)
    model.set_cfg(STRICT, 0, 0)
    model.frame(narrow, 0, 1, 7, 100, rng)
    model.frame(narrow, 0, 1, LAST_XPN, 100, rng)
    lines.append("W")
    model.check_pn(wide)
    model.check_pn(narrow)

    # A key install loads the next PN again
    model.set_cfg(STRICT, 1, 0)
    model.install(narrow, 1)
    model.check_pn(narrow)
    model.frame(narrow, 0, 1, 1, 100, rng)
    model.frame(narrow, 0, 1, 9, 100, rng)
    model.frame(narrow, 0, 1, 4, 100, rng)
    lines.append("W")
    model.check_pn(narrow)
    return lines


# Shortest frames of one SC per group at the minimum gap: suite, SecTAG form, confidentiality
# and offset code
MIN_GAP_GROUPS = ((SUITE_128, "explicit", True, 0), (SUITE_256, "implicit_es", True, 0),
                  (SUITE_XPN_128, "implicit_es", True, 0), (SUITE_XPN_256, "explicit", True, 0),
                  (SUITE_256, "implicit_es", True, 1), (SUITE_XPN_128, "explicit", True, 2),
                  (SUITE_128, "implicit_es", False, 0))
MIN_GAP_FRAMES = 300


def build_min_gap(seed):
    """Frames of 60 bytes (64 with the FCS) back to back at the minimum gap, one SC a group."""
    rng = random.Random(seed)
    lines = []
    model = Model(lines)
    lines.append(f"# generated by gen_secy_rx_cases.py min_gap, seed {seed}")

    model.set_cfg(CHECK, 1, 0)
    for sc, (suite, sci_mode, encrypt, offset) in enumerate(MIN_GAP_GROUPS):
        model.add_sc(sc, rng.getrandbits(64) & ~0xFFFF | 1, offset)
        sa = Sa(rng, sc, sc % 4, suite)
        model.install(sa)
        lines.append("B 1")
        for _ in range(MIN_GAP_FRAMES):
            model.frame(sa, sc, sc % 4, sa.next_pn, 60, rng, sci_mode=sci_mode, encrypt=encrypt)
        lines.append("B 0")
        model.check_pn(sa)
    return lines


SETS = {"cases": build, "reset": build_reset, "lowest": build_lowest, "wrap": build_wrap,
        "min_gap": build_min_gap}


def main():
    seed = int(sys.argv[1]) if len(sys.argv) > 1 else 1
    path = sys.argv[2] if len(sys.argv) > 2 else "secy_rx_cases.txt"
    kind = sys.argv[3] if len(sys.argv) > 3 else "cases"
    lines = SETS[kind](seed)
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")
    print(f"wrote {sum(1 for l in lines if l.startswith('F'))} frames to {path}")


if __name__ == "__main__":
    main()
