#!/usr/bin/env python3
"""Expected retry fields of the retry corner tests."""

import sys

from retry_expected import ANCHOR, HOUR, MS, Policy, decode
from retry_scenarios import Scenario, tier0

COUNT_MAX = (1 << 24) - 1
LATE_TOP = (1 << 64) - (1 << 53)


def late_limits(first_beyond=False):
    s = Scenario("retry_late_overflow" if first_beyond else "retry_late_limits")
    s.block.program(1, Policy(5, MS))
    s.anchor()

    # Fill limit 5 at the jump, then late calls that each wait 2W from ts_eff
    now = LATE_TOP + (1 if first_beyond else 0) - 2 * MS
    s.send("fill", tier0(1, "k"), 5, now)
    values = [LATE_TOP + 1] if first_beyond else [
        (1 << 21) - 1, (1 << 21) + 1, (1 << 32) - 1, (1 << 32) + 1, (1 << 48) + (1 << 38) + 1,
        1 << 63, LATE_TOP]
    for v in values:
        s.send("v %d" % v, tier0(1, "k"), 5, now + 2 * MS - v)

    # The same call one ns before the decoded wait of the largest value, then at it
    if not first_beyond:
        s.send("before the wait", tier0(1, "k"), 5, LATE_TOP - 1)
        s.send("at the wait", tier0(1, "k"), 5, LATE_TOP)
    return s


def jump_calls(s, jump, stamps):
    """Fill limit 5 at a jump, then calls of cost 5 at the given timestamps."""
    s.block.program(1, Policy(5, MS))
    s.anchor()
    s.send("fill", tier0(1, "k"), 5, jump)
    for ts in stamps:
        s.send("ts %d" % ts, tier0(1, "k"), 5, ts)


def late_sum():
    top = LATE_TOP + 1
    s = Scenario("retry_late_sum, sums 2^64 - 1 and 2^64 with 0xD801")
    jump_calls(s, top - 2 * MS, [top - ((1 << 63) + 2), top - ((1 << 63) + 1)])
    first = s
    s = Scenario("retry_late_sum, sums 2^64 - 1 and 2^64 with 0x2FA2")
    jump = (1 << 64) - 1 - 2_000_896
    jump_calls(s, jump, [jump, jump + 1, 0])
    return [first, s]


def late_beyond():
    s = Scenario("retry_late_beyond")
    jump = (1 << 64) - 1 - 1_499_999
    jump_calls(s, jump, [jump, 0, 1 << 53])
    return [s]


def sliding_edges():
    s = Scenario("retry_sliding_edges")
    b = s.block
    b.program(1, Policy(4, 1 << 41))
    b.program(2, Policy(2, HOUR, count_denied=True))
    b.program(3, Policy(0, MS, count_denied=True))
    b.program(4, Policy(11, MS, count_denied=True))
    b.program(5, Policy(1000, MS, "token", 1))
    b.program(6, Policy(100, MS))
    s.anchor()

    # W = 2^41 with d = 4, where the lane is an exact multiple of 2^34 - 1
    for cost in (4, 1, 3, 4):
        s.send("p cost %d" % cost, tier0(1, "p"), cost, ANCHOR)

    # W 3,600 s with d = 2^23 and a = 2^23 - 1
    for i in range(128):
        s.block.request(tier0(2, "q"), 65535, ANCHOR + 10)
    s.send("q fill 127", tier0(2, "q"), 127, ANCHOR + 10)
    s.send("q cost 1", tier0(2, "q"), 1, ANCHOR + 10)

    # Limit 0 with denied calls counted, then cost 0 = limit
    s.send("r cost 3", tier0(3, "r"), 3, ANCHOR + 20)
    s.send("r cost 0", tier0(3, "r"), 0, ANCHOR + 20)

    # Three tiers: tier 0 counts and allows with h = prev, then h = prev - 1
    three = [(0, 4, "k"), (1, 5, "T20"), (2, 6, "R20")]
    s.send("k cost 8", three, 8, ANCHOR + 30)
    for i in range(4):
        s.send("k call %d" % i, three, 1, ANCHOR + MS + 500)
    s.send("r late 500", tier0(3, "r"), 0, ANCHOR + MS)
    s.send("r next", tier0(3, "r"), 0, ANCHOR + 2 * MS)
    s.send("p window A + 1", tier0(1, "p"), 1, ANCHOR + (1 << 41))
    return s


def bucket_edges():
    s = Scenario("retry_bucket_edges")
    b = s.block
    b.program(1, Policy(10, MS, "token", 5))
    b.program(2, Policy(10, MS, "gcra", 5))
    b.program(3, Policy(1, HOUR - 1, "token", 1))
    b.program(4, Policy(1, HOUR - 1, "gcra", 1))
    b.program(5, Policy(COUNT_MAX, MS, "token", 65535))
    b.program(6, Policy(COUNT_MAX, MS, "gcra", 65535))
    b.program(7, Policy(10, MS, "token", 5, count_denied=True))
    b.program(8, Policy(10, MS, "gcra", 5, count_denied=True))
    s.anchor()
    for policy, key in ((1, "t"), (2, "g")):
        for i in range(3):
            s.send("%s fill" % key, tier0(policy, key), 1, ANCHOR + 123_457)
        r = s.send("%s cost B" % key, tier0(policy, key), 5, ANCHOR + 123_457)
        print("      reset_ns %d" % s.block.reset_time(r["lanes"][0]))
        s.send("%s cost 7" % key, tier0(policy, key), 7, ANCHOR + 123_457)
    for policy, key in ((3, "th"), (4, "gh")):
        s.send("%s first" % key, tier0(policy, key), 1, ANCHOR + 200_001)
        s.send("%s second" % key, tier0(policy, key), 1, ANCHOR + 200_001)
    for policy, key in ((5, "tm"), (6, "gm")):
        s.send("%s first" % key, tier0(policy, key), 65535, ANCHOR + 300_003)
        s.send("%s second" % key, tier0(policy, key), 65535, ANCHOR + 300_003)
        s.send("%s cost 17" % key, tier0(policy, key), 17, ANCHOR + 300_003)

    # Filled at e 999,000 and denied in the next window from the rolled way
    rolled = ((1, "tr"), (2, "gr"), (7, "tc"), (8, "gc"))
    for policy, key in rolled:
        for i in range(5):
            s.send("%s fill" % key, tier0(policy, key), 1, ANCHOR + 999_000)
    for policy, key in rolled:
        s.send("%s rolled" % key, tier0(policy, key), 2, ANCHOR + MS + 10)
    return s


def full_edges():
    s = Scenario("retry_full_edges")
    b = s.block
    b.program(1, Policy(10, 5 * MS, "token", 5, action="deny"))
    b.program(2, Policy(10, MS))
    b.program(3, Policy(10, MS, action="mark"))
    b.program(4, Policy(20, MS))
    b.program(5, Policy(10, MS, action="deny"))
    s.anchor()

    # Row R1: two ways of the bucket policy and two of a 1 ms policy
    b.share_row(0, ["r0", "r1", "r2", "r3", "r4", "r5"], "R1")
    for key, policy in (("r0", 1), ("r1", 1), ("r2", 2), ("r3", 2)):
        s.send(key, tier0(policy, key), 1, ANCHOR + 100)
    for offset, cost in enumerate((3, 5, 7)):
        s.send("r4 cost %d" % cost, tier0(1, "r4"), cost, ANCHOR + 700_000 + offset)

    # Full tier under mark beside a tier that denies
    for offset, (key, cost) in enumerate((("d1", 10), ("d2", 5), ("r5", 11), ("r5", 10))):
        tiers = [(0, 3, key), (1, 4, "T9")]
        s.send("%s cost %d" % (key, cost), tiers, cost, ANCHOR + 700_003 + offset)

    # Row R2 just below the wrap of the coarse time
    wrap = (1 << 46) - 1_500_000
    b.share_row(0, ["w0", "w1", "w2", "w3", "w4"], "R2")
    for key in ("w0", "w1", "w2", "w3"):
        s.send(key, tier0(2, key), 1, wrap)
    r = s.send("w4", tier0(5, "w4"), 1, wrap + 100)
    s.send("w4 e W - 1", tier0(5, "w4"), 1, wrap + MS - 1)
    s.send("w4 late 1000", tier0(5, "w4"), 1, wrap + MS - 1001)
    s.send("w4 replay", tier0(5, "w4"), 1, wrap + 100 + decode(r["field"]))
    return s


def tier_enables(tiers):
    s = Scenario("retry_tier_enables, %d tiers" % tiers)
    b = s.block
    b.program(7, Policy(5, MS))
    b.program(8, Policy(0, MS))
    b.program(9, Policy(100, MS))
    s.anchor()

    # Tier 1 disabled in the profile, tiers 1 and 2 enabled but absent from a one-tier build
    x = [(0, 7, "x")] + ([(2, 9, "R30")] if tiers == 3 else [])
    y = [(0, 7, "y")] + ([(1, 8, "T31"), (2, 8, "R31")] if tiers == 3 else [])
    for key, path in (("x", x), ("y", y)):
        s.send("%s first" % key, path, 5, ANCHOR + 40_000)
        s.send("%s second" % key, path, 5, ANCHOR + 40_000)
    return s


def main():
    runs = [late_limits(), late_limits(True), *late_sum(), *late_beyond(), sliding_edges(),
            bucket_edges(), full_edges(), tier_enables(3), tier_enables(1)]
    failures = sum(s.failures for s in runs)
    print("\n%d replays denied" % failures)
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
