"""Pcaps of the top-level path tests, in the format of klt_stim."""
import math
import struct

from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Dot1AD, Dot1Q, Ether
from scapy.packet import Raw

from klt_stim import (ACK, FILL, FEED_GROUP, FEED_SRC, HEARTBEAT, ORDER, UPDATE, Session, feed_frame,
                      feed_traffic, order_msg, pad, update_msg)

PACKET_DPORT = {"A": 6003, "B": 6004}
VLAN_DPORT = 6005
SET_BITS = 12


def order_set(session, order_id, salt=0):
    key = ((session << 64) | order_id) ^ (((salt & 0x3F) << 64) | ((salt & 0xFFFFFFFF) << 32) | (salt & 0xFFFFFFFF))
    index = 0
    while key:
        index ^= key & ((1 << SET_BITS) - 1)
        key >>= SET_BITS
    return index


def case_overflow(case):
    # six orders in one set of four ways, then acks, fills, a repeat and a seventh order
    session = Session(0, case.rng)
    case.add(2, 500, session.syn("out"))
    case.add(3, 500, session.syn("in"))
    case.add(0, 1000, feed_frame("A", update_msg(0, 1)))
    crowded = [low | (high << SET_BITS) for high, low in ((0, 5), (1, 4), (3, 6), (2, 7), (4, 1), (5, 0))]
    assert len({order_set(0, oid) for oid in crowded + [2 | (7 << SET_BITS)]}) == 1 and order_set(0, 9) != order_set(0, 5)

    now = 2000
    for oid in crowded + [9, crowded[1]]:
        session.queue("out", order_msg(ORDER, 0, 1, oid))
        case.add(2, now, session.send("out"))
        now += 500
    for kind, oid in ((ACK, crowded[4]), (ACK, crowded[0]), (FILL, crowded[0]), (ACK, crowded[0]), (ACK, 9)):
        session.queue("in", order_msg(kind, 0, 0, oid))
        case.add(3, now, session.send("in"))
        now += 500
    session.queue("out", order_msg(ORDER, 0, 1, 2 | (7 << SET_BITS)))
    case.add(2, now, session.send("out"))


def case_order_reuse(case):
    # run with age limits of 5 units: a full set ages out and takes two new orders
    session = Session(0, case.rng)
    case.add(2, 500, session.syn("out"))
    case.add(3, 500, session.syn("in"))
    case.add(0, 1000, feed_frame("A", update_msg(0, 1)))
    crowded = [low | (high << SET_BITS) for high, low in ((0, 5), (1, 4), (3, 6), (2, 7), (4, 1), (5, 0))]
    assert len({order_set(0, oid) for oid in crowded}) == 1

    now = 2000
    for oid in crowded[:4]:
        session.queue("out", order_msg(ORDER, 0, 1, oid))
        case.add(2, now, session.send("out"))
        now += 500
    now = 20000
    for oid in crowded[4:]:
        session.queue("out", order_msg(ORDER, 0, 1, oid))
        case.add(2, now, session.send("out"))
        now += 500
    for oid in (crowded[0], crowded[1], crowded[2], crowded[4], crowded[5]):
        session.queue("in", order_msg(ACK, 0, 0, oid))
        case.add(3, now, session.send("in"))
        now += 500


def case_conv(case):
    # A/B pairs with B copies 20 ns to 5 us behind, log-uniform
    for n in range(300):
        t = 1000 + 600 * n
        delay = int(20 * math.exp(case.rng.uniform(0, math.log(250))))
        case.add(0, t, feed_frame("A", update_msg(0, 100 + n)))
        case.add(1, t + delay, feed_frame("B", update_msg(0, 100 + n)))


def packet(line, first, messages):
    # line B carries its packet sequence little-endian after a 2-byte count
    if line == "A":
        header = struct.pack(">IHH", first, len(messages), 0)
    else:
        header = struct.pack("<HIH", len(messages), first, 0)
    payload = header + b"".join(messages)
    return feed_frame(line, payload, dport=PACKET_DPORT[line])


def case_packet_seq(case):
    # packet sequence plus message index, with a gap, a heartbeat and a repeated packet
    upd = update_msg(2, 0xDEAD)
    beat = update_msg(2, 0xBEEF, kind=HEARTBEAT)
    case.add(4, 1000, packet("A", 100, [upd, upd, upd]))
    case.add(5, 1400, packet("B", 100, [upd, upd, upd]))
    case.add(4, 2000, packet("A", 103, [upd, beat, upd]))
    case.add(4, 3000, packet("A", 111, [upd, upd]))
    case.add(5, 3300, packet("B", 111, [upd, upd]))
    case.add(4, 4000, packet("A", 103, [upd, beat, upd]))


def vlan_frame(tags, seq):
    pkt = Ether(src="02:00:00:00:0a:01", dst="01:00:5e:01:01:01")
    for ethertype, vlan in tags:
        pkt = pkt / (Dot1AD(vlan=vlan) if ethertype == 0x88A8 else Dot1Q(vlan=vlan))
    pkt = pkt / IP(src=FEED_SRC["A"], dst=FEED_GROUP["A"], ttl=8) / \
        UDP(sport=5000, dport=VLAN_DPORT, chksum=0) / Raw(update_msg(3, seq))
    return pad(bytes(pkt))


VLAN_FRAMES = (
    [(0x8100, 100)],
    [(0x88A8, 200), (0x8100, 100)],
    [(0x8100, 200)],
    [(0x88A8, 300), (0x8100, 100)],
    [],
    [(0x8100, 100), (0x8100, 100), (0x8100, 100)],
    [(0x8100, 100), (0x8100, 200)],
    [(0x88A8, 100)],
)


def case_vlan(case):
    for n, tags in enumerate(VLAN_FRAMES):
        case.add(6, 1000 + 1000 * n, vlan_frame(tags, 700 + n))


def ring_phase(case, phase):
    feed_traffic(case, 1000, 80, seq_base=10000 * phase)


def case_ring_phase1(case):
    ring_phase(case, 1)


def case_ring_phase2(case):
    ring_phase(case, 2)


def case_ring_phase3(case):
    ring_phase(case, 3)


def case_ring_phase4(case):
    ring_phase(case, 4)


def case_ring_phase6(case):
    ring_phase(case, 6)


def case_ring_single(case):
    case.add(0, 1000, feed_frame("A", update_msg(3, 50)))


def alarm_pairs(case, first):
    for n in range(200):
        t = 1000 + 200 * n
        case.add(0, t, feed_frame("A", update_msg(0, first + n)))
        case.add(1, t + 150, feed_frame("B", update_msg(0, first + n)))


def case_ring_alarm(case):
    # A/B pairs for two alarms far apart, then quiet until the boundary
    alarm_pairs(case, 100)


def case_ring_alarm2(case):
    alarm_pairs(case, 1000)


def case_slew_hold(case):
    # A/B pairs every 100 ns while the slews of the hold test fire
    for n in range(900):
        t = 1000 + n * 100
        case.add(0, t, feed_frame("A", update_msg(0, 50 + n)))
        case.add(1, t + 100, feed_frame("B", update_msg(0, 50 + n)))


def long_bad(case, error):
    # two updates of 100 and 60 bytes per frame on both lines, every other A copy
    # ending with the error; the frame after a truncated one starts with the /S/
    # that cuts it
    for n in range(12):
        t = 1000 + 700 * n
        seq = 100 + 2 * n
        payload = update_msg(0, seq, length=100) + update_msg(0, seq + 1, length=60)
        bad = n % 2 == 1
        case.add(0, t, feed_frame("A", payload), error=error if bad else None)
        if bad and error == "trunc":
            case.add(0, t + 1, feed_frame("A", update_msg(1, 500 + n)))
        case.add(1, t + 250, feed_frame("B", payload))


def case_udp_long_fcs(case):
    long_bad(case, "fcs")


def case_udp_long_echar(case):
    long_bad(case, "echar")


def case_udp_long_trunc(case):
    long_bad(case, "trunc")


def case_udp_trunc_cuts(case):
    # line A frames cut by the next frame's /S/ after the given number of bytes, so
    # that the first FCS byte falls at cut - 4, each followed by a one-update frame
    frames = (
        # inside the IPv4 header and inside the UDP header
        ([(100, UPDATE)], 32),
        ([(100, UPDATE)], 40),
        # inside the length field of the second message
        ([(33, UPDATE), (40, UPDATE)], 80),
        # 17 bytes into a message, whose first 32 bytes were not delivered
        ([(33, UPDATE), (60, UPDATE)], 96),
        # 186 bytes into an unmapped 200-byte message and 46 bytes into a 60-byte one
        ([(200, HEARTBEAT), (40, UPDATE)], 232),
        ([(12, UPDATE), (60, UPDATE), (30, UPDATE)], 104),
        # on the boundary after the second message
        ([(30, HEARTBEAT), (36, UPDATE), (40, UPDATE)], 112),
        # past the end of the IPv4 total length
        ([(12, UPDATE), (12, UPDATE)], 88),
    )
    for n, (messages, cut) in enumerate(frames):
        t = 1000 + 1000 * n
        seq = 10 * (n + 1)
        payload = b"".join(update_msg(0, seq + i, length=length, kind=kind)
                           for i, (length, kind) in enumerate(messages))
        case.add(0, t, feed_frame("A", payload), error=f"trunc:{cut}")
        case.add(0, t + 1, feed_frame("A", update_msg(1, 500 + n)))


def claim_ip_length(frame, keep, total):
    # the frame cut after keep bytes, with an IPv4 total length and header checksum of its own
    frame = bytearray(frame[:keep])
    frame[16:18] = struct.pack(">H", total)
    frame[24:26] = b"\0\0"
    words = sum(struct.unpack(">10H", bytes(frame[14:34])))
    while words >> 16:
        words = (words & 0xFFFF) + (words >> 16)
    frame[24:26] = struct.pack(">H", ~words & 0xFFFF)
    return bytes(frame)


def case_udp_short_ip(case):
    # frames that end 70 bytes into a 100-byte update, 250 bytes into a 300-byte
    # one or 20 bytes into a 100-byte one, with IPv4 total lengths that claim a
    # 60-byte update behind it, each followed by a plain one-update frame
    frames = (
        (100, 112, None), (300, 292, None), (100, 112, "fcs"), (300, 292, "fcs"),
        (100, 112, "echar_end"), (300, 292, "echar_end"), (100, 62, None), (100, 62, "echar_end"),
    )
    for n, (length, keep, error) in enumerate(frames):
        payload = update_msg(0, 10 + 2 * n, length=length) + update_msg(0, 11 + 2 * n, length=60)
        frame = claim_ip_length(feed_frame("A", payload), keep, 28 + len(payload))
        case.add(0, 1000 + 1000 * n, frame, error=error)
        case.add(0, 1500 + 1000 * n, feed_frame("A", update_msg(1, 500 + n)))


CASES = {name[5:]: fn for name, fn in globals().items() if name.startswith("case_")}
