#!/usr/bin/env python3
"""Pcaps of the 100G load, mode and reset tests, in the format of klt_stim.

Files are named <name>[_<part>]_p<n>.pcap for a 25G port and <name>[_<part>]_g<g>.pcap
for a 100G group. A part is loaded when the test reaches it.
"""
import argparse
import pathlib
import random
import struct

from scapy.layers.inet import IP, TCP
from scapy.layers.l2 import Ether
from scapy.packet import Raw
from scapy.utils import RawPcapWriter

from klt_stim import (CLIENT_IP, EXCHANGE_IP, EXCHANGE_PORT, ORDER, ORDER_LEN, feed_frame,
                      full_load_frames, order_msg, pad, update_msg)

WIDE_MESSAGE = 32
SHORT_ORDER_DPORT = 9100
CLIENT_BASE_PORT = 40000


def short_order(channel, seq, order_id):
    return struct.pack(">BBHH", ORDER, channel, seq & 0xFFFF, order_id & 0xFFFF)


def deal_parser(src_ip, dst_ip, sport, dport):
    """Parser of a TCP segment in 100G mode, by the dealer's hash."""
    words = [int.from_bytes(bytes(map(int, ip.split("."))), "big") for ip in (src_ip, dst_ip)]
    words.append((sport << 16) | dport)
    folded = 0
    for word in words:
        folded ^= word
    folded ^= folded >> 16
    folded ^= folded >> 8
    folded ^= folded >> 4
    folded ^= folded >> 2
    return folded & 3


class PortSession:
    """The outbound side of one order session, with a chosen client port."""

    def __init__(self, client_port, rng, dport=EXCHANGE_PORT):
        self.client_port = client_port
        self.dport = dport
        self.isn = rng.randrange(2**32)
        self.stream = b""
        self.sent = 0

    def parser(self):
        return deal_parser(CLIENT_IP, EXCHANGE_IP, self.client_port, self.dport)

    def frame(self, seq, payload, flags="PA"):
        pkt = Ether(src="02:00:00:00:0b:%02x" % (self.client_port & 0xFF), dst="02:00:00:00:0c:01") / \
            IP(src=CLIENT_IP, dst=EXCHANGE_IP, ttl=64) / \
            TCP(sport=self.client_port, dport=self.dport, seq=seq & 0xFFFFFFFF, ack=1,
                flags=flags, window=65535)
        if payload:
            pkt = pkt / Raw(payload)
        return pad(bytes(pkt))

    def syn(self):
        return self.frame(self.isn, b"", flags="S")

    def queue(self, data):
        self.stream += data

    def send(self, nbytes=None):
        start = self.sent
        end = len(self.stream) if nbytes is None else start + nbytes
        self.sent = end
        return self.frame(self.isn + 1 + start, self.stream[start:end])

    def pending(self):
        return len(self.stream) - self.sent


def client_ports(count, parsers, first=CLIENT_BASE_PORT):
    """Client ports whose sessions with the exchange land on the given parsers, in turn."""
    chosen = []
    port = first
    while len(chosen) < count:
        if deal_parser(CLIENT_IP, EXCHANGE_IP, port, EXCHANGE_PORT) == parsers[len(chosen) % len(parsers)]:
            chosen.append(port)
        port += 1
    return chosen


class WideCase:
    def __init__(self, name, seed):
        self.name = name
        self.rng = random.Random(seed)
        self.files = {}

    def add(self, where, time_ns, frame, part=""):
        frames = self.files.setdefault((part, where), [])
        frames.append((int(time_ns), len(frames), frame))

    def note(self, *words):
        print(" ".join(str(word) for word in words))

    def write(self, out):
        out.mkdir(parents=True, exist_ok=True)
        for old in out.glob(f"{self.name}_*.pcap"):
            old.unlink()
        for (part, where), frames in sorted(self.files.items()):
            frames.sort(key=lambda item: item[:2])
            stem = f"{self.name}_{part}_{where}" if part else f"{self.name}_{where}"
            writer = RawPcapWriter(str(out / f"{stem}.pcap"), linktype=1, nano=True, sync=False)
            writer.write_header(None)
            for time_ns, _, frame in frames:
                writer.write_packet(frame, sec=time_ns // 10**9, usec=time_ns % 10**9, caplen=len(frame),
                                    wirelen=len(frame))
            writer.close()


class Collector:
    """Adapts klt_stim's generators, which add by port number, to a named file."""

    def __init__(self, case, part=""):
        self.case = case
        self.part = part
        self.rng = case.rng

    def add(self, port, time_ns, frame, error=None):
        assert error is None
        self.case.add(f"p{port}", time_ns, frame, self.part)


def feed_updates(case, where, count, start_ns=0, spacing_ns=100, channel=0, first_seq=1, part=""):
    for n in range(count):
        case.add(where, start_ns + n * spacing_ns, feed_frame("A", update_msg(channel, first_seq + n)), part)


def one_message_frames(line, channel, seqs):
    template = bytearray(feed_frame(line, update_msg(channel, 0)))
    for seq in seqs:
        message = update_msg(channel, seq)
        template[42:42 + len(message)] = message
        yield bytes(template)


def sized_frame(line, channel, first_seq, length):
    """A frame of the given length (FCS included) of 32-byte updates, trailer after the IPv4 datagram."""
    count = (length - 4 - 42) // WIDE_MESSAGE
    if count == 0:
        return feed_frame(line, update_msg(channel, first_seq)), 1
    payload = b"".join(update_msg(channel, first_seq + i, length=WIDE_MESSAGE) for i in range(count))
    frame = feed_frame(line, payload)
    frame += bytes(length - 4 - len(frame))
    assert len(frame) == length - 4
    return frame, count


# cases

def case_wide_full(case, count=6000):
    # both groups at line rate, channel 0 closing on port 4 and channel 1 on port 0
    a0 = one_message_frames("A", 0, range(1, count // 2 + 1))
    b1 = one_message_frames("B", 1, range(1, count // 2 + 1))
    a1 = one_message_frames("A", 1, range(1, count // 2 + 1))
    b0 = one_message_frames("B", 0, range(1, count // 2 + 1))
    for _ in range(count // 2):
        case.add("g0", 0, next(a0))
        case.add("g0", 0, next(b1))
        case.add("g1", 0, next(a1))
        case.add("g1", 0, next(b0))


def case_wide_mixed(case, count=6000, per_port=1500):
    # group 0 at line rate with A and B copies of channel 0, ports 4 to 7 at full load
    a0 = one_message_frames("A", 0, range(1, count // 2 + 1))
    b0 = one_message_frames("B", 0, range(1, count // 2 + 1))
    for _ in range(count // 2):
        case.add("g0", 0, next(a0))
        case.add("g0", 0, next(b0))
    full_load_frames(Collector(case), [4, 5, 6, 7], per_port)


def case_wide_sizes(case, count=1200):
    # frames of 64 to 1,522 bytes at line rate, each A frame followed by its B copy
    seq = 1
    lengths = [64, 78, 1522] + [case.rng.randint(64, 1522) for _ in range(count // 2 - 3)]
    for length in lengths:
        frame_a, messages = sized_frame("A", 0, seq, length)
        frame_b, _ = sized_frame("B", 0, seq, length)
        case.add("g0", 0, frame_a)
        case.add("g0", 0, frame_b)
        seq += messages
    case.note("messages", 2 * (seq - 1))


def order_segments(case, session, where, start_ns, count, cited, first_id, per_segment=(3, 8),
                   spacing_ns=0.0, part=""):
    """Segments of whole orders, each citing one of the cited updates."""
    order_id = first_id
    for n in range(count):
        for _ in range(case.rng.randint(*per_segment)):
            channel, seq = case.rng.choice(cited)
            session.queue(order_msg(ORDER, channel, seq, order_id))
            order_id += 1
        case.add(where, start_ns + n * spacing_ns, session.send(), part)
    return order_id


def case_wide_overflow(case):
    # three sessions on one parser at line rate, a fourth one on another parser at a low rate
    feed_updates(case, "p4", 100)
    cited = [(0, 1 + n) for n in range(100)]
    heavy = [PortSession(port, case.rng) for port in client_ports(3, [1])]
    light = PortSession(client_ports(1, [2], first=41000)[0], case.rng)
    for session in heavy + [light]:
        case.add("g0", 10_000, session.syn())
    order_id = 1
    for n in range(600):
        session = heavy[n % 3]
        order_id = order_segments(case, session, "g0", 12_000, 1, cited, order_id)
        if n % 12 == 0:
            order_id = order_segments(case, light, "g0", 12_000, 1, cited, order_id)
    case.note("sessions", *[s.client_port for s in heavy + [light]])


def case_wide_sessions(case):
    # four sessions of one host pair on four parsers, each at a quarter of the line rate,
    # then one of them alone at about 40 Gb/s
    feed_updates(case, "p4", 100)
    cited = [(0, 1 + n) for n in range(100)]
    sessions = [PortSession(port, case.rng) for port in client_ports(4, [0, 1, 2, 3])]
    for session in sessions:
        case.add("g0", 10_000, session.syn())
    order_id = 1
    for n in range(4000):
        order_id = order_segments(case, sessions[n % 4], "g0", 12_000, 1, cited, order_id, per_segment=(1, 1))
    over = sessions[1]
    order_id = order_segments(case, over, "g0", 80_000, 1200, cited, order_id, per_segment=(1, 1),
                              spacing_ns=7.5 * 2.56)
    case.note("sessions", *[s.client_port for s in sessions])


def cut_segments(case, session, where, count, cited, first_id, spacing_ns=0.0, start_ns=0, part="",
                 close=False):
    """Segments of one and a half orders, so that most of them end inside an order."""
    order_id = first_id
    step = ORDER_LEN + ORDER_LEN // 2
    for n in range(count):
        while session.pending() < step:
            channel, seq = case.rng.choice(cited)
            session.queue(order_msg(ORDER, channel, seq, order_id))
            order_id += 1
        last = close and n == count - 1
        case.add(where, start_ns + n * spacing_ns, session.send(None if last else step), part)
    return order_id


def case_wide_mode(case):
    # one session through 25G, 100G and 25G again, each change with segments in flight and an
    # order cut across it (segments of 30 bytes, so parts of 31, 40 and 30 end inside an order)
    feed_updates(case, "p4", 100, part="a")
    cited = [(0, 1 + n) for n in range(100)]
    session = PortSession(client_ports(1, [2])[0], case.rng)
    case.add("p0", 10_000, session.syn(), "a")
    order_id = cut_segments(case, session, "p0", 31, cited, 1, start_ns=12_000, part="a")
    order_id = cut_segments(case, session, "g0", 40, cited, order_id, spacing_ns=40, part="b")
    order_id = cut_segments(case, session, "p0", 30, cited, order_id, part="c")
    order_id = cut_segments(case, session, "p0", 10, cited, order_id, start_ns=2_000, part="d", close=True)
    case.note("session", session.client_port, "parser", session.parser())
    case.note("orders", order_id - 1)


def case_wide_reset(case):
    # Part a, cut by the reset, has frames of any length at line rate. Part b runs after it with
    # 64-byte frames at line rate and a session within one parser's rate.
    for index, length in enumerate(case.rng.randint(64, 1522) for _ in range(300)):
        frame, _ = sized_frame("A" if index % 2 == 0 else "B", 1, 1 + 50 * (index // 2), length)
        case.add("g0", 0, frame, "a")
    a0 = one_message_frames("A", 1, range(5001, 5501))
    b0 = one_message_frames("B", 1, range(5001, 5501))
    for _ in range(500):
        case.add("g0", 0, next(a0), "b")
        case.add("g0", 0, next(b0), "b")
    for part, first in (("a", 1), ("b", 5001)):
        feed_updates(case, "p4", 100, first_seq=first, part=part)
        session = PortSession(client_ports(1, [3])[0], case.rng)
        cited = [(0, first + n) for n in range(100)]
        case.add("g0", 8_000, session.syn(), part)
        cut_segments(case, session, "g0", 60, cited, first, spacing_ns=40, start_ns=10_000, part=part, close=True)
    case.note("session", session.client_port, "parser", session.parser())


def case_wide_limit(case):
    # One session of 514-byte segments of 76 six-byte orders, 65 words each at the parser, run
    # with max_len 514. Seven back to back leave at most six segments (390 words) ahead of a
    # decision, within the payload limit even with the new segment's own 65 words, so none is
    # dropped. The next ones follow every 96 cycles, ten more than the parser needs for one, and
    # a later burst of 60 runs the parser into its limit.
    feed_updates(case, "p4", 100)
    session = PortSession(client_ports(1, [1], first=42000)[0], case.rng, dport=SHORT_ORDER_DPORT)
    case.add("g0", 10_000, session.syn())
    order_id = 1
    burst = 6 * (514 + 20) / 32
    times = [12_000] * 7 + [12_000 + 2.56 * (burst + 96 * (n + 1)) for n in range(25)] + [40_000] * 60
    for n, time_ns in enumerate(times):
        for _ in range(76):
            session.queue(short_order(0, case.rng.randint(1, 100), order_id))
            order_id += 1
        frame = session.send()
        assert len(frame) == 510
        case.add("g0", time_ns, frame)
    case.note("session", session.client_port, "parser", session.parser())


CASES = {name[5:]: fn for name, fn in globals().items() if name.startswith("case_")}


def main(cases=CASES):
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=sorted(cases))
    parser.add_argument("--name")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="dv/tests/cases")
    opts = parser.parse_args()
    case = WideCase(opts.name or opts.case, opts.seed)
    cases[opts.case](case)
    case.write(pathlib.Path(opts.out))


if __name__ == "__main__":
    main()
