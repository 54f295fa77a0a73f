"""Pcaps of the random 100G tests, in the format of klt_stim_wide.

Every frame of a 100G port passes a pacer that keeps the port's load within the dealer's wait
limit, and "pace g words" reports what it delayed. "count ..." lines give the stimulus figures.
"""
import struct

from klt_stim import ACK, FILL, ORDER, ORDER_LEN, Session, feed_frame, order_msg
from klt_stim_wide import WideFrames

CYCLE_NS = 2.56

# a token bucket of 0.5 words per cycle and 200 words, counting each frame's words with its
# preamble and gap
PACE_RATE = 0.5
PACE_BURST = 200

MESSAGES_PER_FRAME = 16
FEED_HEADER = 42
FCS = 4


class Port:
    """Frames of one port with wanted times, a 100G one paced on writing."""

    def __init__(self, case, port, wide_group=None):
        self.case = case
        self.port = port
        self.wide = WideFrames(case, wide_group) if wide_group is not None else None
        self.frames = []

    def add(self, time_ns, frame, error=None, lane=None, follower=None):
        self.frames.append([float(time_ns), len(self.frames), frame, error, lane, follower])

    def flush(self):
        self.frames.sort(key=lambda item: item[:2])
        if self.wide is None:
            for time_ns, _, frame, error, _, _ in self.frames:
                self.case.add(self.port, time_ns, frame, error=error)
            return 0, 0.0
        tokens = PACE_BURST
        last = 0.0
        delayed = 0
        latest = 0.0
        for item in self.frames:
            time_ns, _, frame, error, lane, follower = item
            words = sum((len(f) + FCS + 20 + 7) // 8 for f in [frame] + ([follower] if follower else []))
            start = max(time_ns, last)
            tokens = min(PACE_BURST, tokens + (start - last) / CYCLE_NS * PACE_RATE)
            if tokens < words:
                start += (words - tokens) / PACE_RATE * CYCLE_NS
                tokens = words
                delayed += 1
                latest = max(latest, start - time_ns)
            tokens -= words
            last = start
            if lane is None and self.case.rng.random() < 0.5:
                lane = self.case.rng.randrange(4)
            self.wide.add(start, frame, lane=lane, error=error)
            if follower:
                self.wide.add(start, follower)
        return delayed, latest


def split_lengths(rng, capacity, count):
    base, extra = divmod(capacity, count)
    lengths = [base + (1 if n < extra else 0) for n in range(count)]
    rng.shuffle(lengths)
    return lengths


def random_length(rng):
    roll = rng.random()
    if roll < 0.45:
        return rng.randint(64, 160)
    if roll < 0.8:
        return rng.randint(161, 800)
    if roll < 0.95:
        return rng.randint(801, 1521)
    return 1522


def feed_payload(rng, channel, first_seq, length, vlan):
    """Updates that fill a frame of exactly length bytes, FCS included."""
    capacity = length - FCS - FEED_HEADER - (4 if vlan else 0)
    count = rng.randint(max(1, -(-capacity // 200)), min(MESSAGES_PER_FRAME, capacity // 12))
    payload = b""
    for n, size in enumerate(split_lengths(rng, capacity, count)):
        payload += struct.pack(">HBBQ", size, 0x55, channel, first_seq + n) + bytes(size - 12)
    return payload, count


class Feed:
    """A and B copies of one channel, with gaps, duplicates, lost copies and B copies that lead."""

    def __init__(self, case, channel, a_port, b_port):
        self.case = case
        self.channel = channel
        self.a_port = a_port
        self.b_port = b_port
        self.seq = 1000 * (channel + 1)
        self.sent = []  # (time, first, last) of every A frame

    def frame(self, now):
        rng = self.case.rng
        if rng.random() < 0.05:
            self.seq += rng.randint(1, 3)
        vlan = 100 if rng.random() < 0.1 else None
        payload, count = feed_payload(rng, self.channel, self.seq, random_length(rng), vlan)
        first = self.seq
        self.seq += count
        self.a_port.add(now, feed_frame("A", payload, vlan=vlan))
        self.sent.append((now, first, self.seq - 1))
        self.case.counts["updates"] += count
        if rng.random() < 0.95:
            shift = rng.choice((40, 150, 300, 800)) * (1 if rng.random() < 0.8 else -1)
            self.b_port.add(max(0, now + shift), feed_frame("B", payload, vlan=vlan))
            self.case.counts["updates"] += count
        if rng.random() < 0.04:
            size = rng.randint(12, 60)
            single = struct.pack(">HBBQ", size, 0x55, self.channel, first) + bytes(size - 12)
            self.a_port.add(now + 500, feed_frame("A", single))
            self.case.counts["duplicates"] += 1

    def recent(self, now, window_ns=3000):
        """A sequence number sent up to window_ns before now, or None."""
        choices = [(first, last) for time, first, last in self.sent if now - window_ns <= time < now - 100]
        if not choices:
            return None
        first, last = self.case.rng.choice(choices)
        return self.case.rng.randint(first, last)


def order_traffic(case, session, out_port, in_port, feeds, start_ns, end_ns):
    """Orders in segments of one to six, cut, retransmitted and once lost, then acks and fills."""
    rng = case.rng
    out_port.add(start_ns, session.syn("out"))
    in_port.add(start_ns, session.syn("in"))
    now = start_ns + 2000
    order_id = 1 + 10000 * session.number
    acks = []
    lost = False
    while now < end_ns:
        for _ in range(rng.randint(1, 6)):
            feed = rng.choice(feeds)
            seq = feed.recent(now)
            if seq is None:
                seq = feed.seq - 1
            session.queue("out", order_msg(ORDER, feed.channel, seq, order_id))
            acks.append((now + rng.choice((600, 1500, 4000)), order_id))
            order_id += 1
            case.counts["orders"] += 1
        roll = rng.random()
        if roll < 0.15:
            # a carry: the segment ends inside an order
            left = len(session.stream["out"]) - session.sent["out"]
            cut = rng.randint(3, ORDER_LEN - 3)
            out_port.add(now, session.send("out", left - cut))
            now += rng.randint(100, 400)
        elif roll < 0.2 and not lost and now > (start_ns + end_ns) / 2:
            # a gap: these orders never reach the wire
            session.skip("out", len(session.stream["out"]) - session.sent["out"])
            lost = True
            case.counts["lost_segments"] += 1
            now += rng.randint(300, 900)
            continue
        out_port.add(now, session.send("out"))
        if rng.random() < 0.12:
            end = session.sent["out"]
            start = max(0, end - rng.choice((ORDER_LEN, 2 * ORDER_LEN, ORDER_LEN + 7)))
            out_port.add(now + rng.randint(50, 400), session.segment("out", start, end))
            case.counts["retransmissions"] += 1
        now += rng.randint(800, 4000)

    acks.sort()
    while acks:
        now = acks[0][0]
        batch = [acks.pop(0) for _ in range(min(len(acks), rng.randint(1, 6)))]
        for _, oid in batch:
            session.queue("in", order_msg(ACK, 0, 0, oid))
            case.counts["acks"] += 1
            for _ in range(rng.choice((0, 0, 1, 2))):
                session.queue("in", order_msg(FILL, 0, 0, oid))
                case.counts["fills"] += 1
        if rng.random() < 0.15:
            left = len(session.stream["in"]) - session.sent["in"]
            in_port.add(now, session.send("in", left - rng.randint(3, ORDER_LEN - 3)))
            now += rng.randint(100, 400)
        in_port.add(now, session.send("in"))
        if rng.random() < 0.12:
            end = session.sent["in"]
            in_port.add(now + rng.randint(50, 400), session.segment("in", max(0, end - ORDER_LEN), end))
            case.counts["retransmissions"] += 1


ERRORS = ("fcs", "echar", "echar_end", "echar_end:0x07", "trunc", "runt", "oversize", "start_misplaced")


def error_frames(case, port, channel, seq, start_ns, end_ns, count):
    """Frames on a channel of their own, each with one front-end error and /S/ in a random lane."""
    rng = case.rng
    for _ in range(count):
        now = rng.uniform(start_ns, end_ns)
        kind = rng.choice(ERRORS)
        length = random_length(rng)
        payload, messages = feed_payload(rng, channel, seq, length, None)
        seq += messages
        frame = feed_frame("A", payload)
        lane = rng.randrange(4)
        follower = None
        mark = kind
        if kind == "echar" or kind == "start_misplaced":
            mark = f"{kind}:{rng.randrange(len(frame))}"
        # after a start in lane 3, an /S/ in lane 1 or 2 of the next word starts no frame, so a
        # frame started there must not end within lanes 0 and 1 of that word
        shortest = 20 if lane == 3 else 1
        if kind == "runt":
            mark = f"runt:{rng.randint(shortest, 59)}"
        elif kind == "trunc":
            # the next frame's /S/ cuts this one, so it follows at once
            mark = f"trunc:{rng.randint(shortest, len(frame))}@{rng.randrange(4)}"
            follow, messages = feed_payload(rng, channel, seq, random_length(rng), None)
            seq += messages
            follower = feed_frame("A", follow)
        port.add(now, frame, error=mark, lane=lane, follower=follower)
        case.counts["error_" + kind.split(":")[0]] += 1


def wide_random(case, both):
    # group 0 at 100G with group 1 at 25G, or both groups at 100G; traffic over 400 us
    from collections import Counter
    case.counts = Counter()
    rng = case.rng
    end_ns = 400_000
    wide0 = Port(case, 0, wide_group=0)
    if both:
        wide4 = Port(case, 4, wide_group=1)
        ports = {n: wide4 for n in (4, 5, 6, 7)}
    else:
        ports = {n: Port(case, n) for n in (4, 5, 6, 7)}

    # channels 0 and 1: A on port 0, B on port 4; channel 2: A on port 5 (port 4 when both are
    # 100G), B on port 0
    feeds = [Feed(case, 0, wide0, ports[4]), Feed(case, 1, wide0, ports[4]), Feed(case, 2, ports[5], wide0)]
    now = 1000.0
    while now < end_ns:
        rng.choice(feeds).frame(now)
        now += rng.choice((0, 0, 40, 120, 300, 800, 1500)) + rng.uniform(0, 300)

    # sessions 0 and 1 send orders on port 0, sessions 2 and 3 receive acks there
    for number in range(4):
        session = Session(number, rng)
        out_port, in_port = (wide0, ports[6]) if number < 2 else (ports[7], wide0)
        order_traffic(case, session, out_port, in_port, feeds, 500 + 40 * number, end_ns - 8000)

    error_frames(case, wide0, 3, 50000, 2000, end_ns, 90)
    if both:
        error_frames(case, wide4, 3, 70000, 2000, end_ns, 45)

    flushed = {id(wide0): wide0}
    for port in ports.values():
        flushed[id(port)] = port
    for port in flushed.values():
        delayed, latest = port.flush()
        if port.wide is not None:
            print(f"pace {port.wide.group} {delayed} {latest:.0f}")
    for name, value in sorted(case.counts.items()):
        print(f"count {name} {value}")


def case_wide_random(case):
    wide_random(case, both=False)


def case_wide_random_both(case):
    wide_random(case, both=True)


CASES = {name[5:]: fn for name, fn in globals().items() if name.startswith("case_")}
