"""Request sequences of the directed retry tests, in the order the tests send them."""

from retry_expected import ANCHOR, HOUR, MS, Block, Policy, decode, replay_allowed, show

class Scenario:
    """One test: a block, its keys and the rows it prints."""

    def __init__(self, title):
        self.title = title
        self.block = Block()
        self.failures = 0
        print("\n== %s" % title)

    def anchor(self):
        self.block.request([], 1, ANCHOR, name="anchor")

    def send(self, name, tiers, cost, ts, replay=True, per_call=False):
        result = self.block.request(tiers, cost, ts, per_call, name)
        show(result)
        if replay:
            again = replay_allowed(self.block, tiers, cost, result, per_call)
            if again is False:
                self.failures += 1
                print("      REPLAY DENIED at +%d" % (ts + decode(result["field"]) - ANCHOR))
        return result


def tier0(policy, key):
    return [(0, policy, key)]


def retry_sliding():
    s = Scenario("retry_sliding")
    b = s.block
    b.program(1, Policy(1_000_000, MS, count_denied=True))
    b.program(2, Policy(10, MS))
    b.program(3, Policy(10, MS, count_denied=True))
    b.program(4, Policy((1 << 24) - 1, MS, count_denied=True))
    b.program(5, Policy(1000, HOUR))
    s.anchor()

    # Window A: previous counts
    for i in range(16):
        cost = 65535 if i < 15 else 999_999 - 15 * 65535
        s.send("a4 fill %d" % i, tier0(1, "k0"), cost, ANCHOR)
    s.send("small k1 cost 8 e 0", tier0(2, "k1"), 8, ANCHOR)
    s.send("small k1 cost 5 e 0", tier0(2, "k1"), 5, ANCHOR)
    s.send("small k1 cost 11 e 0", tier0(2, "k1"), 11, ANCHOR)
    s.send("zero k3 cost 10", tier0(3, "k3"), 10, ANCHOR)
    for i in range(257):
        s.send("sat k4 call %d" % i, tier0(4, "k4"), 65535, ANCHOR, replay=(i == 256))
    s.send("sat k4 call 257", tier0(4, "k4"), 65535, ANCHOR)
    s.send("small k2 cost 8 e W-1", tier0(2, "k2"), 8, ANCHOR + 999_999)
    s.send("small k2 cost 5 e W-1", tier0(2, "k2"), 5, ANCHOR + 999_999)

    # Window A + 1: counted denials at e = 0
    for i in range(10):
        cost = 65535 if i < 9 else 600_000 - 9 * 65535
        s.send("a4 counted %d" % i, tier0(1, "k0"), cost, ANCHOR + MS)
    s.send("zero k3 cost 5 e 0", tier0(3, "k3"), 5, ANCHOR + MS)
    s.send("zero k3 cost 0 e 1", tier0(3, "k3"), 0, ANCHOR + MS + 1)
    s.send("small k1 cost 5 e 100000", tier0(2, "k1"), 5, ANCHOR + MS + 100_000)

    # Count-denied cleared, then A4 and its replay
    b.program(1, Policy(1_000_000, MS))
    r = s.send("a4", tier0(1, "k0"), 1, ANCHOR + MS + 500_000)
    s.send("a4 replay", tier0(1, "k0"), 1, ANCHOR + MS + 500_000 + decode(r["field"]))

    # Hour windows
    s.send("hour k5 cost 900", tier0(5, "k5"), 900, ANCHOR + 3 * MS)
    s.send("hour k5 cost 600 e W/2", tier0(5, "k5"), 600, ANCHOR + HOUR + HOUR // 2)
    s.send("hour k6 cost 700 e W/2", tier0(5, "k6"), 700, ANCHOR + HOUR + HOUR // 2)
    s.send("hour k6 cost 400 e W/2", tier0(5, "k6"), 400, ANCHOR + HOUR + HOUR // 2)
    s.send("hour k6 cost 400 e W-1", tier0(5, "k6"), 400, ANCHOR + 2 * HOUR - 1)
    s.send("hour k6 cost 400 e 0", tier0(5, "k6"), 400, ANCHOR + 2 * HOUR)
    return s


def retry_bucket():
    s = Scenario("retry_bucket")
    b = s.block
    b.program(1, Policy(10, MS, "token", 5))
    b.program(2, Policy(10, MS, "gcra", 5))
    b.program(3, Policy(1000, HOUR, "token", 10))
    b.program(4, Policy(1000, HOUR, "gcra", 10))
    s.anchor()

    # Hour buckets at e = 0
    for pol, key in ((3, "h0"), (4, "h1")):
        for i in range(10):
            s.send("%s call %d e 0" % (key, i), tier0(pol, key), 1, ANCHOR, replay=False)
        s.send("%s call 10 e 0" % key, tier0(pol, key), 1, ANCHOR)

    # Millisecond buckets within the window, cost above B and cost 0
    for pol, key, e in ((1, "t0", 100_000), (2, "g0", 150_000)):
        for i in range(5):
            s.send("%s call %d" % (key, i), tier0(pol, key), 1, ANCHOR + e)
        s.send("%s cost 0 full" % key, tier0(pol, key), 0, ANCHOR + e)
        s.send("%s call 5" % key, tier0(pol, key), 1, ANCHOR + e)
        s.send("%s cost 6" % key, tier0(pol, key), 6, ANCHOR + e)

    # Across the boundary
    for pol, key in ((1, "t1"), (2, "g1")):
        for i in range(5):
            s.send("%s call %d" % (key, i), tier0(pol, key), 1, ANCHOR + 999_000)
        s.send("%s cost 3" % key, tier0(pol, key), 3, ANCHOR + 999_000)

    # Replays across the boundary
    s.send("t1 replay", tier0(1, "t1"), 3, ANCHOR + 999_000 + 201_088)
    s.send("g1 replay", tier0(2, "g1"), 3, ANCHOR + 999_000 + 300_032)

    # Hour boundary
    for pol, key in ((3, "h2"), (4, "h3")):
        for i in range(10):
            s.send("%s call %d" % (key, i), tier0(pol, key), 1, ANCHOR + HOUR - MS, replay=False)
        s.send("%s cost 5" % key, tier0(pol, key), 5, ANCHOR + HOUR - MS)
        s.send("%s cost 11" % key, tier0(pol, key), 11, ANCHOR + HOUR - MS)
    s.send("h2 replay", tier0(3, "h2"), 5, ANCHOR + HOUR - MS + 14_403_239_936)
    s.send("h3 replay", tier0(4, "h3"), 5, ANCHOR + HOUR - MS + 18_001_952_768)
    return s


def retry_full_set(tiers=3):
    s = Scenario("retry_full_set (%d tiers)" % tiers)
    b = s.block
    b.program(1, Policy(10, MS, action="deny"))
    b.program(2, Policy(10, MS, action="deny"))
    b.program(3, Policy(10, 2 * MS, action="deny"))
    b.program(4, Policy(10, 3 * MS, action="deny"))
    b.program(5, Policy(10, 5 * MS, action="deny"))
    b.program(6, Policy(10, MS, action="deny"))
    b.program(7, Policy(10, MS, action="allow"))
    b.program(8, Policy(10, MS, action="mark"))
    b.program(9, Policy(5, MS))
    b.program(10, Policy(12, MS))
    b.share_row(0, ["a0", "a1", "a2", "a3", "a4"], "rowA")
    b.share_row(0, ["b0", "b1", "b2", "b3", "b4"], "rowB")
    s.anchor()

    # Row A: four keys of policy 1, row B: four keys of other policies
    for key in ("a0", "a1", "a2", "a3"):
        s.send("%s takes a way" % key, tier0(1, key), 1, ANCHOR + 100)
    for key, pol in (("b0", 4), ("b1", 2), ("b2", 5), ("b3", 3)):
        s.send("%s takes a way" % key, tier0(pol, key), 1, ANCHOR + 100)
    s.send("b4 on row B", tier0(6, "b4"), 1, ANCHOR + 500_000)
    s.send("a4 at 0.9 ms", tier0(1, "a4"), 1, ANCHOR + 900_000)
    s.send("a4 cost 11", tier0(1, "a4"), 11, ANCHOR + 900_001)
    s.send("a4 action allow", tier0(7, "a4"), 1, ANCHOR + 900_002)
    s.send("a4 action mark", tier0(8, "a4"), 1, ANCHOR + 900_003)
    if tiers >= 2:
        s.send("x9 fills tier 1 (allow)", [(0, 7, "x9"), (1, 9, "T9")], 5, ANCHOR + 900_004)
        s.send("a4 allow beside tier 1", [(0, 7, "a4"), (1, 9, "T9")], 1, ANCHOR + 900_005)
        s.send("x10 fills tier 1 (mark)", [(0, 8, "x10"), (1, 9, "T10")], 5, ANCHOR + 900_006)
        s.send("a4 mark beside tier 1", [(0, 8, "a4"), (1, 9, "T10")], 1, ANCHOR + 900_007)
        s.send("x11 fills tier 1", [(0, 7, "x11"), (1, 10, "T11")], 10, ANCHOR + 900_008)
        s.send("a4 cost 11 on allow", [(0, 7, "a4"), (1, 10, "T11")], 11, ANCHOR + 900_009)
    s.send("a4 at A+1 e 300000", tier0(1, "a4"), 1, ANCHOR + 1_300_000)
    s.send("a4 at A+2 - 1", tier0(1, "a4"), 1, ANCHOR + 2 * MS - 1)
    s.send("a4 at A+2 start", tier0(1, "a4"), 1, ANCHOR + 2 * MS)
    r = s.block.log[[x["name"] for x in s.block.log].index("b4 on row B")]
    s.send("b4 replay", tier0(6, "b4"), 1, r["ts"] + decode(r["field"]))
    return s


def retry_tiers():
    s = Scenario("retry_tiers")
    b = s.block
    second = 1_000_000_000
    b.program(1, Policy(10, second, count_denied=True))
    b.program(2, Policy(10, second))
    b.program(3, Policy(10, MS, "token", 5, count_denied=True))
    b.program(4, Policy(100, MS, "token", 4))
    b.program(5, Policy(10, MS, "gcra", 5, count_denied=True))
    b.program(6, Policy(100, MS, "gcra", 4))
    b.program(7, Policy(6, MS))
    b.program(8, Policy(10, MS, "token", 5))
    b.program(9, Policy(10, 2 * MS, "gcra", 5))
    b.program(10, Policy(10, 4 * MS, "token", 5))
    b.program(11, Policy(10, MS))
    s.anchor()

    def two(p0, p1, key, n):
        return [(0, p0, key), (1, p1, "T%d" % n)]

    def three(p0, p1, p2, key, n):
        return [(0, p0, key), (1, p1, "T%d" % n), (2, p2, "R%d" % n)]

    # Joins of three mixed tiers, then A1 with buckets, all in the first millisecond
    s.send("j1 cost 5", three(7, 10, 9, "j1", 5), 5, ANCHOR + 100_000)
    s.send("j1 cost 1", three(7, 10, 9, "j1", 5), 1, ANCHOR + 100_000)
    s.send("j2 cost 5", three(11, 8, 9, "j2", 6), 5, ANCHOR + 100_001)
    s.send("j2 cost 5 again", three(11, 8, 9, "j2", 6), 5, ANCHOR + 100_001)
    s.send("j0 cost 5", three(7, 8, 9, "j0", 4), 5, ANCHOR + 100_002)
    s.send("j0 cost 2", three(7, 8, 9, "j0", 4), 2, ANCHOR + 150_000)
    s.send("j3 cost 6", three(11, 8, 9, "j3", 7), 6, ANCHOR + 150_001)
    s.send("token k3 cost 3", two(3, 4, "k3", 2), 3, ANCHOR + 300_000)
    s.send("token k3 cost 2", two(3, 4, "k3", 2), 2, ANCHOR + 300_000)
    s.send("gcra k4 cost 3", two(5, 6, "k4", 3), 3, ANCHOR + 350_000)
    s.send("gcra k4 cost 2", two(5, 6, "k4", 3), 2, ANCHOR + 350_000)
    s.send("token k3 replay", two(3, 4, "k3", 2), 2, ANCHOR + 300_000 + 200_064)
    s.send("gcra k4 replay", two(5, 6, "k4", 3), 2, ANCHOR + 350_000 + 200_064)

    # A1 with sliding windows of 1 s
    s.send("k1 cost 5", two(1, 2, "k1", 1), 5, ANCHOR + second // 10)
    s.send("k2 cost 3", two(1, 2, "k2", 1), 3, ANCHOR + second // 10)
    r = s.send("k1 cost 5 at 0.9 s", two(1, 2, "k1", 1), 5, ANCHOR + 9 * second // 10)
    s.send("k1 replay", two(1, 2, "k1", 1), 5, r["ts"] + decode(r["field"]))
    return s


def retry_field():
    s = Scenario("retry_field")
    b = s.block
    b.program(1, Policy(1_000_000, MS, count_denied=True))
    b.program(2, Policy(5, HOUR))
    b.program(3, Policy(10, MS, soft=3))
    b.program(4, Policy(10, MS, "gcra", 5, soft=2))
    s.anchor()

    # Allowed and marked
    for i in range(5):
        s.send("sliding soft 3 call %d" % i, tier0(3, "m0"), 1, ANCHOR + 10)
    for i in range(5):
        s.send("gcra soft 2 call %d" % i, tier0(4, "m1"), 1, ANCHOR + 10)

    # Hot key of A4
    for i in range(16):
        cost = 65535 if i < 15 else 999_999 - 15 * 65535
        s.send("fill %d" % i, tier0(1, "k0"), cost, ANCHOR + 20)
    for i in range(10):
        cost = 65535 if i < 9 else 600_000 - 9 * 65535
        s.send("counted %d" % i, tier0(1, "k0"), cost, ANCHOR + MS)
    b.program(1, Policy(1_000_000, MS))

    # Waits on the field's steps, then late requests
    edge = ANCHOR + MS + 600_001
    for wait in (4095, 2049, 2048, 2047, 1024, 1023, 1):
        s.send("wait %d" % wait, tier0(1, "k0"), 1, edge - wait)
    s.send("late by 500", tier0(1, "k0"), 1, edge - 1 - 500)
    s.send("late by 5000", tier0(1, "k0"), 1, edge - 1 - 5000)
    s.send("at the edge", tier0(1, "k0"), 1, edge)

    # Largest value: a late timestamp of 0 after a jump
    big = 9_000_000_000_000_000_000
    s.send("big start", tier0(2, "z0"), 5, big)
    s.send("ts 0", tier0(2, "z0"), 5, 0)
    return s


def run_all():
    ok = True
    for scenario in (retry_sliding(), retry_bucket(), retry_full_set(3), retry_full_set(1),
                     retry_tiers(), retry_field()):
        print("%s: %d replays denied" % (scenario.title, scenario.failures))
        ok &= scenario.failures == 0
    return ok
