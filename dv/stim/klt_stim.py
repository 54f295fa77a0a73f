#!/usr/bin/env python3
"""Pcaps of the top-level test cases, one file per port (frames without FCS).

A packet's time is the earliest start of its /S/ in ns after traffic starts.
Frames that the harness corrupts on the wire are printed as "error port index kind".
"""
import argparse
import pathlib
import random
import struct

from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw
from scapy.utils import RawPcapWriter

# message format
UPDATE = 0x55
ORDER = 0x4F
ACK = 0x41
FILL = 0x46
HEARTBEAT = 0x48
UPDATE_LEN = 12
ORDER_LEN = 20
COMPACT_LEN = 6

# lab addresses
FEED_SRC = {"A": "10.0.0.1", "B": "10.0.0.2"}
FEED_GROUP = {"A": "239.1.1.1", "B": "239.1.2.1"}
FEED_DPORT = {"A": 6000, "B": 6001}
COMPACT_DPORT = 6002
CLIENT_IP = "10.1.0.1"
EXCHANGE_IP = "10.2.0.1"
CLIENT_PORT = 40000
EXCHANGE_PORT = 9000
MIN_FRAME = 60


def update_msg(channel, seq, length=UPDATE_LEN, kind=UPDATE):
    head = struct.pack(">HBBQ", length, kind, channel, seq & (2**64 - 1))
    return head + bytes(length - len(head))


def compact_msg(channel, seq):
    return struct.pack(">HBBH", COMPACT_LEN, UPDATE, channel, seq & 0xFFFF)


def order_msg(kind, channel, seq, order_id, length=ORDER_LEN):
    head = struct.pack(">HBBQQ", length, kind, channel, seq, order_id)
    return head + bytes(length - len(head))


def pad(frame):
    return frame + bytes(max(0, MIN_FRAME - len(frame)))


def feed_frame(line, payload, vlan=None, dport=None):
    eth = Ether(src="02:00:00:00:0a:%02x" % (1 if line == "A" else 2),
                dst="01:00:5e:01:01:01")
    if vlan is not None:
        eth = eth / Dot1Q(vlan=vlan)
    pkt = eth / IP(src=FEED_SRC[line], dst=FEED_GROUP[line], ttl=8) / \
        UDP(sport=5000, dport=dport or FEED_DPORT[line], chksum=0) / Raw(payload)
    return pad(bytes(pkt))


class Session:
    """One TCP order session, both directions, byte streams kept for retransmission."""

    def __init__(self, number, rng):
        self.number = number
        self.isn = {"out": rng.randrange(2**32), "in": rng.randrange(2**32)}
        self.stream = {"out": b"", "in": b""}
        self.sent = {"out": 0, "in": 0}

    def _frame(self, direction, seq, payload, flags="PA"):
        client = (CLIENT_IP, CLIENT_PORT + self.number)
        exchange = (EXCHANGE_IP, EXCHANGE_PORT)
        src, dst = (client, exchange) if direction == "out" else (exchange, client)
        mac = 0x10 + self.number if direction == "out" else 0x80 + self.number
        pkt = Ether(src="02:00:00:00:0b:%02x" % mac, dst="02:00:00:00:0c:01") / \
            IP(src=src[0], dst=dst[0], ttl=64) / \
            TCP(sport=src[1], dport=dst[1], seq=seq & 0xFFFFFFFF, ack=1,
                flags=flags, window=65535)
        if payload:
            pkt = pkt / Raw(payload)
        return pad(bytes(pkt))

    def syn(self, direction):
        return self._frame(direction, self.isn[direction], b"", flags="S")

    def queue(self, direction, data):
        self.stream[direction] += data

    def send(self, direction, nbytes=None):
        start = self.sent[direction]
        end = len(self.stream[direction]) if nbytes is None else start + nbytes
        self.sent[direction] = end
        return self.segment(direction, start, end)

    def skip(self, direction, nbytes):
        self.sent[direction] += nbytes

    def segment(self, direction, start, end):
        seq = self.isn[direction] + 1 + start
        return self._frame(direction, seq, self.stream[direction][start:end])


class Case:
    def __init__(self, name, seed):
        self.name = name
        self.rng = random.Random(seed)
        self.ports = {}

    def add(self, port, time_ns, frame, error=None):
        frames = self.ports.setdefault(port, [])
        frames.append((int(time_ns), len(frames), frame, error))

    def write(self, out):
        out.mkdir(parents=True, exist_ok=True)
        for old in out.glob(f"{self.name}_p*.pcap"):
            old.unlink()
        for port, frames in sorted(self.ports.items()):
            frames.sort(key=lambda item: item[:2])
            path = out / f"{self.name}_p{port}.pcap"
            writer = RawPcapWriter(str(path), linktype=1, nano=True, sync=False)
            writer.write_header(None)
            for index, (time_ns, _, frame, error) in enumerate(frames):
                writer.write_packet(frame, sec=time_ns // 10**9,
                                    usec=time_ns % 10**9, caplen=len(frame),
                                    wirelen=len(frame))
                if error:
                    print(f"error {port} {index} {error}")
            writer.close()


# cases

def case_single_ab(case):
    case.add(0, 1000, feed_frame("A", update_msg(0, 1)))
    case.add(1, 1300, feed_frame("B", update_msg(0, 1)))


def feed_traffic(case, start_ns, count, channels=(0, 1), spacing_ns=120, seq_base=0):
    """A and B copies of a few channels with gaps, duplicates, late and leading copies."""
    rng = case.rng
    seq = {ch: seq_base + 1000 * (ch + 1) for ch in channels}
    now = start_ns
    for _ in range(count):
        ch = rng.choice(channels)
        messages = rng.choice((1, 1, 1, 2, 3))
        payload_a = b""
        numbers = []
        for _ in range(messages):
            if rng.random() < 0.05:
                seq[ch] += rng.randint(1, 3)
            numbers.append(seq[ch])
            payload_a += update_msg(ch, seq[ch])
            seq[ch] += 1
        if rng.random() < 0.05:
            payload_a += update_msg(ch, seq[ch], kind=HEARTBEAT)
            seq[ch] += 1
        a_time = now
        b_time = now + rng.choice((40, 150, 300, 800)) * (1 if rng.random() < 0.8 else -1)
        b_time = max(start_ns, b_time)
        case.add(0, a_time, feed_frame("A", payload_a, vlan=100 if rng.random() < 0.1 else None))
        roll = rng.random()
        if roll < 0.05:
            pass
        else:
            case.add(1, b_time, feed_frame("B", payload_a))
        if rng.random() < 0.04:
            case.add(0, a_time + 500, feed_frame("A", update_msg(ch, numbers[0])))
        now += spacing_ns + rng.randint(0, 200)
    return seq


def case_feed_mix(case):
    feed_traffic(case, 1000, 300)
    case.add(0, 200000, feed_frame("A", update_msg(0, 5000)), error="fcs")
    case.add(1, 200000, feed_frame("B", update_msg(0, 5001)), error="echar")


def order_flow(case, session, start_ns, count, cited, first_id=1):
    """Orders citing updates, acks and partial fills, with retransmission and a gap."""
    rng = case.rng
    now = start_ns
    order_id = first_id
    pending = []
    for index in range(count):
        channel, seq, update_time = rng.choice(cited)
        now = max(now, update_time + rng.choice((300, 700, 1500, 4000)))
        session.queue("out", order_msg(ORDER, channel, seq, order_id))
        pending.append((order_id, now))
        order_id += 1
        if index % 7 == 3:
            cut = rng.randint(3, ORDER_LEN - 3)
            case.add(2, now, session.send("out", len(session.stream["out"]) - session.sent["out"] - cut))
            now += 200
            case.add(2, now, session.send("out"))
        else:
            case.add(2, now, session.send("out"))
        if index % 11 == 5:
            end = session.sent["out"]
            case.add(2, now + 150, session.segment("out", end - ORDER_LEN, end))
        if index % 13 == 8:
            end = session.sent["out"]
            session.queue("out", order_msg(ORDER, channel, seq, order_id))
            pending.append((order_id, now + 300))
            order_id += 1
            case.add(2, now + 300, session.segment("out", end - 5, end + ORDER_LEN))
            session.sent["out"] = end + ORDER_LEN
        now += rng.randint(100, 600)

    now += 2000
    for oid, sent in pending:
        ack_time = sent + rng.choice((900, 2500, 6000))
        session.queue("in", order_msg(ACK, 0, 0, oid))
        for _ in range(rng.choice((0, 1, 1, 2, 3))):
            session.queue("in", order_msg(FILL, 0, 0, oid))
        case.add(3, max(now, ack_time), session.send("in"))
        now = max(now, ack_time) + 200
    session.queue("in", order_msg(ACK, 0, 0, 999999))
    case.add(3, now, session.send("in"))
    return order_id


def case_orders(case):
    session = Session(0, case.rng)
    case.add(2, 500, session.syn("out"))
    case.add(3, 500, session.syn("in"))
    cited = []
    rng = case.rng
    now = 2000
    for seq in range(100, 160):
        case.add(0, now, feed_frame("A", update_msg(0, seq)))
        case.add(1, now + rng.choice((60, 250, -80)), feed_frame("B", update_msg(0, seq)))
        cited.append((0, seq, now))
        now += 150
    order_flow(case, session, 3000, 25, cited)


def case_feed_orders(case):
    case_feed_mix(case)
    session = Session(0, case.rng)
    case.add(2, 500, session.syn("out"))
    case.add(3, 500, session.syn("in"))
    cited = [(0, 1000 + n, 1000 + 400 * n) for n in range(40)]
    order_flow(case, session, 5000, 30, cited)


def case_tcp_gap(case):
    session = Session(0, case.rng)
    case.add(2, 500, session.syn("out"))
    for n in range(4):
        session.queue("out", order_msg(ORDER, 0, 10 + n, 100 + n))
    case.add(2, 1000, session.send("out", ORDER_LEN))
    session.skip("out", ORDER_LEN)
    case.add(2, 2000, session.send("out", 2 * ORDER_LEN))
    session.queue("out", order_msg(ORDER, 0, 20, 200) + order_msg(ORDER, 0, 21, 201))
    session.skip("out", 7)
    case.add(2, 3000, session.send("out"))
    session.queue("out", order_msg(ORDER, 0, 22, 202))
    case.add(2, 4000, session.send("out"))


def full_load_frames(case, ports, per_port, start_ns=0, channels=4, seq_base=1, spacing_ns=0.0):
    """Back-to-back 64-byte frames with one update each, A/B copies on port pairs."""
    template = {}
    for port in ports:
        line = "A" if port % 2 == 0 else "B"
        template[port] = feed_frame(line, update_msg(0, 0))
    for port in ports:
        pair = port // 2
        channel = pair % channels
        frame = bytearray(template[port])
        for index in range(per_port):
            seq = seq_base + index
            message = update_msg(channel, seq)
            frame[42:42 + len(message)] = message
            case.add(port, start_ns + index * spacing_ns, bytes(frame))


def case_full_load(case):
    full_load_frames(case, list(range(8)), 1500)


def long_frame(line, channel, first_seq, per_frame=245):
    """A 1,522-byte tagged frame (FCS included): a 2-byte count, then six-byte updates."""
    messages = b"".join(compact_msg(channel, first_seq + i) for i in range(per_frame))
    frame = feed_frame(line, struct.pack(">H", per_frame) + messages, vlan=100,
                       dport=COMPACT_DPORT)
    assert len(frame) == 1518
    return frame


def case_long_frame(case):
    # run with the compact profile on port 0: a 2-byte count, then 245 six-byte
    # updates, fill a 1,522-byte tagged frame (FCS included)
    full_load_frames(case, list(range(1, 8)), 4600)
    per_frame = 245
    seq = 1
    for n in range(24):
        # one frame every 2,000 cycles: the merger releases one event per cycle
        # and the seven short-frame ports already take two thirds of that
        case.add(0, 1000 + 5120 * n + case.rng.randrange(0, 100), long_frame("A", 0, seq))
        seq += per_frame


def case_long_frame2(case):
    # long frames on ports 0 and 2 (channels 0 and 1, line A), full load elsewhere
    full_load_frames(case, [1, 3, 4, 5, 6, 7], 4600)
    for port in (0, 2):
        seq = 1
        for n in range(20):
            start = 1000 + 10240 * n + 5120 * (port // 2) + case.rng.randrange(0, 100)
            case.add(port, start, long_frame("A", port // 2, seq))
            seq += 245


def case_long_frame8(case):
    # full load on every port, and a long frame every 2,000 cycles taking the
    # ports in turn, so that each port carries one every 16,000 cycles. Ports
    # 2j and 2j + 1 carry the same updates as lines A and B.
    full_load_frames(case, list(range(8)), 4600, spacing_ns=26.88)
    for n in range(24):
        port = n % 8
        line = "A" if port % 2 == 0 else "B"
        first = 30000 + 245 * (n // 8)
        start = 1000 + 5120 * n + case.rng.randrange(0, 100)
        case.add(port, start, long_frame(line, port // 2, first))


def case_long_overload2(case):
    # long frames every 600 cycles on ports 0 and 2, full load on the others
    full_load_frames(case, [1, 3, 4, 5, 6, 7], 2000)
    for port in (0, 2):
        seq = 1
        for n in range(12):
            case.add(port, 1000 + 1536 * n, long_frame("A", port // 2, seq))
            seq += 245


def case_long_overload(case):
    # back-to-back long frames on every port, about ten events per cycle
    for port in range(8):
        line = "A" if port % 2 == 0 else "B"
        seq = 1
        for _ in range(6):
            case.add(port, 1000, long_frame(line, port // 2, seq))
            seq += 245


def case_swap_load(case):
    # run with 700 us intervals: full-load bursts across the first two boundaries
    for burst, start in enumerate((0, 690_000, 1_390_000)):
        full_load_frames(case, list(range(8)), 600, start_ns=start,
                         seq_base=1 + burst * 1000)


def case_swap_inflight(case):
    # run with 700 us intervals: same-bin A/B pairs straddling the first boundary
    for n in range(300):
        t = 694_000 + n * 40
        case.add(0, t, feed_frame("A", update_msg(0, 50 + n)))
        case.add(1, t + 512, feed_frame("B", update_msg(0, 50 + n)))


def case_step_boundary(case):
    # run from time base zero with a +50 ns step at 999,800 ns: A/B pairs every
    # 40 ns across the 1 ms boundary, which the time reaches while the step's
    # boundary computation is still running
    for n in range(500):
        t = 990_000 + n * 40
        case.add(0, t, feed_frame("A", update_msg(0, 50 + n)))
        case.add(1, t + 300, feed_frame("B", update_msg(0, 50 + n)))


def case_interval_lead(case):
    # run from time base zero: A/B pairs every 40 ns across the 60 us boundary
    for n in range(20):
        t = 59_600 + n * 40
        case.add(0, t, feed_frame("A", update_msg(0, 50 + n)))
        case.add(1, t + 300, feed_frame("B", update_msg(0, 50 + n)))


def case_step_late(case):
    # run from time base zero: A/B pairs every 100 ns while three steps fire
    for n in range(270):
        t = 48_000 + n * 100
        case.add(0, t, feed_frame("A", update_msg(0, 50 + n)))
        case.add(1, t + 60, feed_frame("B", update_msg(0, 50 + n)))


def case_slew_clamp(case):
    # A/B pairs 100 ns apart before, during and after a slew that holds the time
    for n in range(300):
        t = 1000 + n * 500
        case.add(0, t, feed_frame("A", update_msg(0, 50 + n)))
        case.add(1, t + 100, feed_frame("B", update_msg(0, 50 + n)))


def case_pow2(case):
    # run with a 4 ns increment: a B copy k cycles after its A copy measures exactly 4k ns
    now = 2560
    for n, latency_ns in enumerate((4, 8, 16, 64, 256, 1024, 4096, 65536, 12, 20, 1000)):
        cycles = latency_ns // 4
        case.add(0, now, feed_frame("A", update_msg(0, 10 + n)))
        case.add(1, now + (256 * cycles) // 100, feed_frame("B", update_msg(0, 10 + n)))
        now += 2560 * (1 + cycles // 100 + 2)


def case_seq_wrap(case):
    # seq 5 and seq 5 + ring depth share an entry; the order cites the older one
    ring = 16384
    case.add(0, 1000, feed_frame("A", update_msg(0, 5)))
    case.add(0, 3000, feed_frame("A", update_msg(0, 5 + ring)))
    case.add(1, 3300, feed_frame("B", update_msg(0, 5)))
    session = Session(0, case.rng)
    case.add(2, 500, session.syn("out"))
    session.queue("out", order_msg(ORDER, 0, 5, 77))
    case.add(2, 5000, session.send("out"))
    session.queue("out", order_msg(ORDER, 0, 5 + ring, 78))
    case.add(2, 6000, session.send("out"))


def case_negative_step(case):
    # an order then its ack across a scheduled negative step
    session = Session(0, case.rng)
    case.add(0, 1000, feed_frame("A", update_msg(0, 1)))
    case.add(2, 500, session.syn("out"))
    case.add(3, 500, session.syn("in"))
    session.queue("out", order_msg(ORDER, 0, 1, 5))
    case.add(2, 2000, session.send("out"))
    session.queue("in", order_msg(ACK, 0, 0, 5))
    case.add(3, 20000, session.send("in"))


def case_order_before_b(case):
    # the order reaches the tap after the A copy and before the B copy
    session = Session(0, case.rng)
    case.add(2, 500, session.syn("out"))
    case.add(0, 1000, feed_frame("A", update_msg(0, 42)))
    session.queue("out", order_msg(ORDER, 0, 42, 9))
    case.add(2, 1600, session.send("out"))
    case.add(1, 2600, feed_frame("B", update_msg(0, 42)))


def case_ab_lead(case):
    # A leads by 300 ns on most messages and B by 40 ns on the rest, before corrections
    rng = case.rng
    now = 2000
    for seq in range(500, 700):
        lead_b = rng.random() < 0.1
        a_time = now + (40 if lead_b else 0)
        b_time = now + (0 if lead_b else 300)
        case.add(0, a_time, feed_frame("A", update_msg(1, seq)))
        case.add(1, b_time, feed_frame("B", update_msg(1, seq)))
        now += 700


def case_apply(case):
    # feed pairs before and after the first boundary, where new rules and percentiles apply
    for n in range(300):
        t = 990_000 + n * 70
        case.add(0, t, feed_frame("A", update_msg(0, 100 + n)))
        case.add(1, t + 100 + (n % 7) * 30, feed_frame("B", update_msg(0, 100 + n)))


def case_tcp_back_to_back(case):
    # segments at the minimum gap, each ending inside a message, one of them lost to a bad FCS
    session = Session(0, case.rng)
    case.add(2, 500, session.syn("out"))
    for n in range(60):
        session.queue("out", order_msg(ORDER, 0, 0, 1000 + n))
    step = ORDER_LEN + ORDER_LEN // 2
    sent = 0
    index = 0
    total = len(session.stream["out"])
    while sent < total:
        end = min(total, sent + step)
        case.add(2, 1000, session.segment("out", sent, end), error="fcs" if index == 7 else None)
        if index == 7:
            case.add(2, 1000, session.segment("out", sent, end))
        sent = end
        index += 1


def case_tcp_apply(case):
    # run with 700 us intervals from time base zero and rule 2 changed at the
    # first boundary: a carried order completes in a segment whose key is a few
    # cycles before the boundary, and the new generation starts afresh
    session = Session(0, case.rng)
    case.add(0, 600_000, feed_frame("A", update_msg(0, 1)))
    case.add(2, 600_000, session.syn("out"))
    for n in range(6):
        session.queue("out", order_msg(ORDER, 0, 1, 500 + n))
    case.add(2, 699_000, session.send("out", ORDER_LEN + 8))
    case.add(2, 700_000, session.send("out", 2 * ORDER_LEN - 8))
    case.add(2, 702_000, session.send("out", ORDER_LEN + 8))
    case.add(2, 703_000, session.send("out"))


def case_aging(case):
    # run with age limits of 5 units (6.55 us): late lookups find dead entries
    session = Session(0, case.rng)
    case.add(2, 500, session.syn("out"))
    case.add(3, 500, session.syn("in"))
    case.add(0, 1000, feed_frame("A", update_msg(0, 1)))
    session.queue("out", order_msg(ORDER, 0, 1, 11))
    case.add(2, 3000, session.send("out"))
    session.queue("out", order_msg(ORDER, 0, 1, 12))
    case.add(2, 30000, session.send("out"))
    case.add(1, 35000, feed_frame("B", update_msg(0, 1)))
    session.queue("out", order_msg(ORDER, 0, 1, 13))
    case.add(2, 37000, session.send("out"))
    session.queue("in", order_msg(ACK, 0, 0, 13) + order_msg(FILL, 0, 0, 13))
    case.add(3, 39000, session.send("in"))
    session.queue("in", order_msg(ACK, 0, 0, 11))
    case.add(3, 40000, session.send("in"))


AGE_UNIT_NS = 1310.72


def case_age_limit(case):
    # run with age limits of 5 units and times from time base zero: lookups at
    # ages 4, 5 and 6 in both tables. The lookups at age 5 come late in their
    # unit and those at age 6 early, so that only the event's key decides.
    session = Session(0, case.rng)
    case.add(2, 150 * AGE_UNIT_NS, session.syn("out"))
    case.add(3, 150 * AGE_UNIT_NS, session.syn("in"))
    lookups = ((4, 0.5), (5, 0.95), (6, 0.05))

    # feed store: an update, then an order citing it
    for n, (age, place) in enumerate(lookups):
        stored = 160 + 10 * n
        case.add(0, (stored + 0.5) * AGE_UNIT_NS, feed_frame("A", update_msg(0, 11 + n)))
        session.queue("out", order_msg(ORDER, 0, 11 + n, 101 + n))
        case.add(2, (stored + age + place) * AGE_UNIT_NS, session.send("out"))

    # order table: an order, then its ack
    for n, (age, place) in enumerate(lookups):
        stored = 190 + 10 * n
        session.queue("out", order_msg(ORDER, 0, 11, 201 + n))
        case.add(2, (stored + 0.5) * AGE_UNIT_NS, session.send("out"))
        session.queue("in", order_msg(ACK, 0, 0, 201 + n))
        case.add(3, (stored + age + place) * AGE_UNIT_NS, session.send("in"))

    # feed store: an update, then its copy on line B
    for n, (age, place) in enumerate(lookups):
        stored = 220 + 10 * n
        case.add(0, (stored + 0.5) * AGE_UNIT_NS, feed_frame("A", update_msg(1, 21 + n)))
        case.add(1, (stored + age + place) * AGE_UNIT_NS, feed_frame("B", update_msg(1, 21 + n)))

    # order table: an order, then the same order again
    for n, (age, place) in enumerate(lookups):
        stored = 250 + 10 * n
        session.queue("out", order_msg(ORDER, 0, 11, 301 + n))
        case.add(2, (stored + 0.5) * AGE_UNIT_NS, session.send("out"))
        session.queue("out", order_msg(ORDER, 0, 11, 301 + n))
        case.add(2, (stored + age + place) * AGE_UNIT_NS, session.send("out"))


def case_errors(case):
    for n, kind in enumerate((None, "fcs", "echar", "trunc", "runt", "oversize", None)):
        case.add(0, 1000 + n * 1000, feed_frame("A", update_msg(0, 300 + n)), error=kind)


def case_random(case, starts=(100_000, 600_000, 1_300_000)):
    # run with 700 us intervals from time base zero: three bursts, the second
    # and third of them crossing a boundary
    session = Session(0, case.rng)
    case.add(2, 90_000, session.syn("out"))
    case.add(3, 90_000, session.syn("in"))
    order_id = 1
    for burst, start in enumerate(starts):
        seq_base = 5000 * burst
        feed_traffic(case, start, 600, channels=(0, 1, 2), seq_base=seq_base)
        cited = [(0, seq_base + 1000 + n, start + 300 * n) for n in range(60)]
        order_id = order_flow(case, session, start + 3000, 40, cited, first_id=order_id)
        for n in range(20):
            if case.rng.random() < 0.3:
                case.add(0, start + 150_000 + 900 * n,
                         feed_frame("A", update_msg(2, seq_base + 9000 + n)),
                         error=case.rng.choice(("fcs", "echar", "runt")))


def case_random_short(case):
    # the first two bursts alone, over one interval end
    case_random(case, starts=(100_000, 600_000))


def case_time_wrap(case):
    # run with a step at 20 us that lands 40 us short of the 2^64 ns wrap and a
    # step scheduled at 20 us after it: A/B pairs every 500 ns, a burst of pairs
    # on channel 1 and orders across the wrap, with the traffic held off around
    # both steps
    session = Session(0, case.rng)
    case.add(2, 1_000, session.syn("out"))
    case.add(3, 1_000, session.syn("in"))
    seq = 3000
    cited = []
    for n in range(300):
        t = 3_000 + 500 * n
        if 16_000 <= t < 26_000 or 76_000 <= t < 86_000:
            continue
        lead = 150 + (n % 9) * 40
        case.add(0, t, feed_frame("A", update_msg(0, seq)))
        case.add(1, t + lead, feed_frame("B", update_msg(0, seq)))
        if 50_000 <= t < 62_000:
            cited.append((0, seq, t))
        seq += 1
    for n in range(20):
        t = 59_000 + 100 * n
        case.add(4, t, feed_frame("A", update_msg(1, 8000 + n)))
        case.add(5, t + 300, feed_frame("B", update_msg(1, 8000 + n)))
    for n, (channel, cited_seq, t) in enumerate(cited[::2]):
        session.queue("out", order_msg(ORDER, channel, cited_seq, 700 + n))
        case.add(2, t + 900, session.send("out"))
        session.queue("in", order_msg(ACK, 0, 0, 700 + n))
        case.add(3, t + 2_100, session.send("in"))


def case_rule_hold(case):
    # run with 100 us intervals from time base zero: pairs on two channels and a
    # 1,486-byte frame of 60 updates on port 4 in flight at the first boundary,
    # then pairs between the applies and after the second one at 800 us
    for n in range(40):
        t = 98_000 + 100 * n
        case.add(0, t, feed_frame("A", update_msg(0, 100 + n)))
        case.add(1, t + 300, feed_frame("B", update_msg(0, 100 + n)))
        case.add(2, t + 20, feed_frame("A", update_msg(2, 100 + n)))
        case.add(3, t + 250, feed_frame("B", update_msg(2, 100 + n)))
    messages = b"".join(update_msg(1, 500 + i, length=24) for i in range(60))
    case.add(4, 99_800, feed_frame("A", messages))
    case.add(5, 100_100, feed_frame("B", messages))
    for start, base in ((400_000, 1000), (805_000, 2000)):
        for n in range(40):
            t = start + 200 * n
            case.add(0, t, feed_frame("A", update_msg(0, base + n)))
            case.add(1, t + 300, feed_frame("B", update_msg(0, base + n)))


def case_rule_hold_full(case):
    # run with 100 us intervals from time base zero and the compact profile on
    # every port: three long frames back to back on each port, the last keyed
    # about 20 cycles before the boundary, so that every event queue is full of
    # events keyed before it when the boundary applies
    for port in range(8):
        line = "A" if port % 2 == 0 else "B"
        for n, start in enumerate((98_960, 99_460, 99_960)):
            case.add(port, start, long_frame(line, port // 2, 1 + 245 * n))


def case_thresh_hold_full(case):
    # the frames of rule_hold_full, then one-update A/B frames on every port
    # over the 9 us after the boundary, so that those queued when the boundary
    # token leaves the merger follow it into the tracker during its copy
    case_rule_hold_full(case)
    for port in range(8):
        line = "A" if port % 2 == 0 else "B"
        for n in range(100):
            case.add(port, 101_000 + 80 * n, feed_frame(line, update_msg(port // 2, 5000 + n)))


def case_thresh_apply(case):
    # run with 100 us intervals from time base zero: same-bin A/B pairs every
    # 40 ns straddling the first boundary, at which new thresholds apply
    for n in range(120):
        t = 97_600 + n * 40
        case.add(0, t, feed_frame("A", update_msg(0, 50 + n)))
        case.add(1, t + 300, feed_frame("B", update_msg(0, 50 + n)))


def at_cycle(cycle):
    # pcap time of a frame due in a given cycle from time base zero, at 2.56 ns a cycle
    return cycle * 256 // 100


# the time is zero up to cycle 4 and advances 2.56 ns a cycle from there
MARKER_MISS_BOUNDARY = 4 + -(-200_000 * 100 // 256)


def case_marker_miss(case):
    # run with 200 us intervals from time base zero. The order-to-ack p50 rests among ten
    # acks about 20 us after their orders. Thirteen orders sent between P - 170 and P - 100
    # cycles are acknowledged in one frame at P - 60, behind 34 acks of unknown orders, so
    # that the p50 falls through the five words of the acks 1.6 to 4.3 us after their orders
    # in the last 13 updates before the swap at the boundary P.
    boundary = MARKER_MISS_BOUNDARY
    session = Session(0, case.rng)
    case.add(2, 100_000, session.syn("out"))
    case.add(3, 100_000, session.syn("in"))

    def order(order_id):
        session.queue("out", order_msg(ORDER, 0, 1, order_id))

    def ack(order_id):
        session.queue("in", order_msg(ACK, 0, 0, order_id))

    # ten acks about 20 us after their orders
    for n in range(10):
        order(100 + n)
        case.add(2, 105_000 + 300 * n, session.send("out"))
    for n in range(10):
        ack(100 + n)
        case.add(3, 125_000 + 400 * n, session.send("in"))

    # five acks a word or more apart
    for n, latency in enumerate((1_600, 2_000, 2_600, 3_300, 4_300)):
        order(200 + n)
        case.add(2, 140_000 + 6_000 * n, session.send("out"))
        ack(200 + n)
        case.add(3, 140_000 + 6_000 * n + latency, session.send("in"))

    # thirteen orders in three segments, then their acks behind the unknown ones
    late = iter(range(300, 313))
    for start, count in ((170, 4), (145, 4), (120, 5)):
        for _ in range(count):
            order(next(late))
        case.add(2, at_cycle(boundary - start), session.send("out"))
    for n in range(34):
        ack(900_000 + n)
    for order_id in range(300, 313):
        ack(order_id)
    case.add(3, at_cycle(boundary - 60), session.send("in"))


CASES = {name[5:]: fn for name, fn in globals().items() if name.startswith("case_")}


def main():
    import klt_stim_paths
    import klt_stim_wide
    import klt_stim_wide_random
    CASES.update(klt_stim_paths.CASES)
    CASES.update(klt_stim_wide.CASES)
    CASES.update(klt_stim_wide_random.CASES)
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("--name")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="dv/tests/cases")
    opts = parser.parse_args()
    case = Case(opts.name or opts.case, opts.seed)
    CASES[opts.case](case)
    case.write(pathlib.Path(opts.out))


if __name__ == "__main__":
    main()
