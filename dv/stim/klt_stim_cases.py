#!/usr/bin/env python3
"""Pcaps of the top-level tests of single cases, in the format of klt_stim_wide_load
(<name>_p<n>.pcap for a 25G port, <name>_g<g>.pcap for a 100G group).
"""
import struct

from klt_stim import ACK, ORDER, ORDER_LEN, Session, feed_frame, order_msg, pad, update_msg
from klt_stim_wide_load import PortSession, client_ports, sized_frame
from klt_stim_wide_load import main as run_cases

ONE_BYTE_DPORT = 9200
ONE_BYTE_PER_SEGMENT = 100
ONE_BYTE_SEGMENTS = 13
FILLER_LEN = 64

LONG_FRAME_LEN = 2036
SHORT_FRAME_LEN = 66
DEAL_PAIRS = 12
PAIR_CYCLES = 500
FIRST_LEAD = 215
LEAD_STEP = 7
SWEEP_FIRST_LEAD = 255
SWEEP_LAST_LEAD = 300

ONE_BYTE_FEED_DPORT = 9300
ONE_BYTE_FEED_MESSAGES = 1472
PACKET_SEQ = 5000


def ip_checksum(frame):
    frame[24:26] = b"\0\0"
    words = sum(struct.unpack(">10H", bytes(frame[14:34])))
    while words >> 16:
        words = (words & 0xFFFF) + (words >> 16)
    frame[24:26] = struct.pack(">H", ~words & 0xFFFF)


def with_ip_length(frame, total, tail=b""):
    # the frame ends at its IPv4 total length, then tail bytes follow that are not payload
    length = struct.unpack(">H", frame[16:18])[0]
    body = bytearray(frame[:14 + length])
    body = body[:14 + min(total, length)] + bytearray(tail)
    body[16:18] = struct.pack(">H", total)
    ip_checksum(body)
    return pad(bytes(body))


def relabel(frame, total):
    # every byte kept, only the IPv4 total length changed
    frame = bytearray(frame)
    frame[16:18] = struct.pack(">H", total)
    ip_checksum(frame)
    return bytes(frame)


def cut_frame(frame, keep):
    # the frame ends after keep bytes, its IPv4 total length unchanged
    assert keep >= 60
    return bytes(frame[:keep])


def junk(length):
    return bytes((0xA5 + 7 * i) & 0xFF for i in range(length))


def short_ip_segments(case, out, back, feed, start_ns):
    """One order session with padded and short segments, its acknowledgments and the cited updates."""
    session = Session(0, case.rng)
    orders = [order_msg(ORDER, 0, 1 + n, 100 + n) for n in range(18)]
    for n in range(18):
        case.add(feed, start_ns + 100 * n, feed_frame("A", update_msg(0, 1 + n)))
    for message in orders:
        session.queue("out", message)
    stream = session.stream["out"]
    now = start_ns + 3000
    case.add(out, now - 1000, session.syn("out"))
    case.add(back, now - 1000, session.syn("in"))

    def segment(start, end):
        return session.segment("out", start, end)

    def at(offset):
        return 20 * offset

    def add(frame):
        nonlocal now
        case.add(out, now, frame)
        now += 1000

    # orders 0 and 1, then an order-like tail behind the total length
    add(with_ip_length(segment(at(0), at(2)), 40 + at(2), order_msg(ORDER, 0, 1, 900)))

    # five bytes of order 2 in a minimum frame with Ethernet padding, then the rest of it and order 3
    add(segment(at(2), at(2) + 5))
    add(segment(at(2) + 5, at(4)))

    # a total length that ends inside the TCP header, then the same bytes whole
    add(relabel(segment(at(4), at(6)), 20 + 12))
    add(segment(at(4), at(6)))

    # a total length that ends 10 bytes into order 7, with junk in its place, then the rest of it
    add(with_ip_length(segment(at(6), at(8)), 40 + 30, junk(10)))
    add(segment(at(7) + 10, at(9)))

    # short: cut 10 bytes into order 10, with 14 of its bytes delivered, then the segment whole
    whole = segment(at(9), at(12))
    add(cut_frame(whole, 54 + 30))
    add(whole)

    # short: order 12 ends in the bytes taken as the FCS, so it can have been decided early
    whole = segment(at(12), at(14))
    add(cut_frame(whole, 54 + 16))
    add(whole)

    # short while 8 bytes of order 14 are carried: the carry completes in it and waits for the resend
    add(segment(at(14), at(14) + 8))
    whole = segment(at(14) + 8, at(16))
    add(cut_frame(whole, 54 + 20))
    add(whole)

    # short and ahead of the stream, which counts no gap, then orders 16 and 17 in order
    add(cut_frame(segment(at(17), at(18)), 54 + 12))
    add(segment(at(16), at(17)))
    add(segment(at(17), at(18)))

    # acknowledgments
    for n in range(18):
        session.queue("in", order_msg(ACK, 0, 0, 100 + n))
    case.add(back, now + 2000, session.send("in"))


def case_tcp_short_ip(case):
    short_ip_segments(case, "p2", "p3", "p0", 1000)


def case_wide_tcp_short(case):
    short_ip_segments(case, "g0", "p5", "p4", 1000)


def case_wide_late_order(case):
    # One session of 13 segments back to back, each a 64-byte filler message and 100 one-byte
    # messages, all on one parser, which takes about 120 cycles for each; its later segments commit
    # more than the skew after their keys. Three sessions of 20-byte orders on the other parsers go
    # on meanwhile and for 8 us after.
    slow = PortSession(client_ports(1, [0], first=43000)[0], case.rng, dport=ONE_BYTE_DPORT)
    slow_parser = slow.parser()
    others = [PortSession(port, case.rng) for port in
              client_ports(3, [p for p in range(4) if p != slow_parser], first=41000)]
    filler = bytes([FILLER_LEN]) + bytes(FILLER_LEN - 1)
    for n in range(ONE_BYTE_SEGMENTS):
        slow.queue(filler + bytes([1]) * ONE_BYTE_PER_SEGMENT)
        case.add("g0", 2000, slow.send())
    order_id = 1
    for n in range(100):
        for k, session in enumerate(others):
            session.queue(order_msg(ORDER, 0, 1, order_id))
            order_id += 1
            case.add("g0", 1500 + 100 * n + 30 * k, session.send())
    case.note("slow", slow.client_port, "parser", slow_parser)
    case.note("others", *[session.client_port for session in others])


def cycle_ns(cycle):
    # the latest whole ns that the harness rounds up to this cycle, 2.56 ns a cycle
    return cycle * 256 // 100


def case_wide_deal_long_short(case):
    # A long A frame, then a short B frame with the copy of one of its updates 215 + 7k cycles
    # after it, so that the short frames are decided while the long frame's parser still works.
    # Pairs with leads of 255 to 300 cycles in steps of one follow, so the cycles in which the
    # long frame's parser refuses a short frame are met for any commit delay in that range.
    leads = [FIRST_LEAD + LEAD_STEP * k for k in range(DEAL_PAIRS)]
    leads += range(SWEEP_FIRST_LEAD, SWEEP_LAST_LEAD + 1)
    seq = 1
    for k, lead in enumerate(leads):
        start = 100 + PAIR_CYCLES * k
        long_frame, count = sized_frame("A", 0, seq, LONG_FRAME_LEN)
        assert k < count
        short_frame = feed_frame("B", update_msg(0, seq + k, length=SHORT_FRAME_LEN - 46))
        assert len(short_frame) + 4 == SHORT_FRAME_LEN
        case.add("g0", cycle_ns(start), long_frame)
        case.add("g0", cycle_ns(start + lead), short_frame)
        seq += count
    case.note("pairs", DEAL_PAIRS, "lead", FIRST_LEAD, LEAD_STEP)
    case.note("sweep", SWEEP_FIRST_LEAD, SWEEP_LAST_LEAD)


def case_event_queue_overflow(case):
    # one frame of one-byte messages after a 4-byte packet sequence, 1,522 bytes with its FCS
    payload = struct.pack(">I", PACKET_SEQ) + bytes(i & 0xFF for i in range(ONE_BYTE_FEED_MESSAGES))
    frame = feed_frame("A", payload, dport=ONE_BYTE_FEED_DPORT)
    assert len(frame) == 1518
    case.add("p0", 1000, frame)
    case.note("messages", ONE_BYTE_FEED_MESSAGES, "seq", PACKET_SEQ)


CASES = {name[5:]: fn for name, fn in globals().items() if name.startswith("case_")}


if __name__ == "__main__":
    run_cases(CASES)
