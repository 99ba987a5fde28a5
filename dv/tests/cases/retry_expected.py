#!/usr/bin/env python3
"""Expected retry fields of the directed retry tests."""

import argparse
import sys

ANCHOR = 14_401_000_000_000
MS = 1_000_000
HOUR = 3_600_000_000_000
COUNT_MAX = (1 << 24) - 1
COARSE = 20
EXPIRY_MOD = 1 << 26
NO_TIME = 0xFFFF


def ceil_div(a, b):
    return -((-a) // b)


def log2_floor(value):
    return value.bit_length() - 1


# Fixed-point estimate of the interface specification
def prev_weighted(prev, elapsed, window):
    p = log2_floor(window)
    shift = 41 - p
    recip = ((1 << (p + 32)) - 1) // window
    q = ((elapsed << shift) * recip) >> 41
    return ceil_div(prev * ((1 << 32) - q), 1 << 32)


# Bucket rate and drain
def bucket_rate(limit, window):
    z = 31 + log2_floor(limit) - log2_floor(window)
    if z >= 0:
        rate = ceil_div(window << z, limit)
    else:
        rate = ceil_div(window, limit << -z)
    return rate, z


def drain(kind, elapsed, limit, window):
    if kind == "token":
        return (elapsed * limit // window) << 10
    return (elapsed * limit << 10) // window


def scaled(value, rate, z):
    return ceil_div(value * rate, 1 << (z + 10))


# Reciprocal and lane of the retry unit
def reciprocal(divisor):
    lz = 24 - divisor.bit_length()
    dn = divisor << lz
    index = (dn >> 15) - 256
    y0 = (1 << 19) // (2 * index + 513)
    y1 = (y0 * ((1 << 34) - dn * y0)) >> 23
    y = (y1 * ((1 << 44) - dn * y1)) >> 29
    return y, lz


def lane(window, divisor, amount):
    y, lz = reciprocal(divisor)
    return ceil_div(window * (32 * amount + 1) * y, 1 << (62 - lz))


def encode(value):
    if value < 2048:
        return value
    top = log2_floor(value)
    exp = top - 9
    mant = ceil_div(value, 1 << (top - 10))
    if mant == 2048:
        exp += 1
        mant = 1024
    frac = mant - 1024
    if exp > 63 or (exp == 63 and frac == 1023):
        return NO_TIME
    return (exp << 10) | frac


def decode(field):
    exp, frac = field >> 10, field & 1023
    if exp == 0:
        return frac
    return (1024 + frac) << (exp - 1)


class Policy:
    def __init__(self, limit, window, kind="sliding", burst=0, action="allow", count_denied=False,
                 soft=None):
        self.limit = limit
        self.window = window
        self.kind = kind
        self.burst = burst
        self.action = action
        self.count_denied = count_denied
        self.soft = limit if soft is None else soft
        self.start = 0
        self.label = 0


class Way:
    def __init__(self, key, policy, label, curr, prev, expiry):
        self.key = key
        self.policy = policy
        self.label = label
        self.curr = curr
        self.prev = prev
        self.expiry = expiry


class Block:
    """Counter rows, windows and decisions of a whole test, request by request."""

    def __init__(self):
        self.policies = {}
        self.now = 0
        self.rows = {}
        self.shared = {}
        self.log = []

    def program(self, index, policy):
        old = self.policies.get(index)
        restarts = old is None or old.window != policy.window or old.kind != policy.kind or (
            policy.kind != "sliding" and (old.limit, old.burst) != (policy.limit, policy.burst))
        if old is not None:
            if restarts:
                k = (self.now - old.start) // old.window
                policy.start = self.now
                policy.label = old.label + k + 3
            else:
                policy.start, policy.label = old.start, old.label
        self.policies[index] = policy

    def share_row(self, tier, keys, name):
        for key in keys:
            self.shared[(tier, key)] = name

    def row(self, tier, key):
        name = self.shared.get((tier, key), key)
        return self.rows.setdefault((tier, name), [None] * 4)

    def window_of(self, index, t):
        policy = self.policies[index]
        k = (t - policy.start) // policy.window
        return policy.label + k, policy.start + k * policy.window

    def restart_rule(self, t):
        for policy in self.policies.values():
            k = (self.now - policy.start) // policy.window
            start_n = policy.start + k * policy.window
            if t >= start_n + 4 * policy.window:
                policy.start = t
                policy.label = policy.label + k + 3

    def request(self, tiers, cost, ts, per_call=False, name=""):
        """tiers: list of (tier, policy index, key). Returns the decision and the retry."""
        t = max(ts, self.now)
        late = t - ts
        self.restart_rule(t)
        self.now = max(self.now, ts)
        coarse = (t >> COARSE) % EXPIRY_MOD
        c = 1 if per_call else cost
        lanes = []
        for tier, index, key in tiers:
            policy = self.policies[index]
            label, start = self.window_of(index, t)
            elapsed = t - start
            ways = self.row(tier, key)

            # Find the way, roll it, or allocate
            def expired(way):
                return (coarse - way.expiry) % EXPIRY_MOD < (1 << 25)

            slot = None
            for i, way in enumerate(ways):
                if way is not None and way.key == key and way.policy == index:
                    slot = i
            if slot is None:
                for i, way in enumerate(ways):
                    if way is None or expired(way) or (way.policy == index
                                                       and label - way.label >= 2):
                        slot = i
                        break
                if slot is not None:
                    ways[slot] = None
            info = dict(tier=tier, policy=policy, index=index, key=key, label=label, start=start,
                        elapsed=elapsed, slot=slot, ways=ways)
            if slot is None:
                own = [label - w.label for w in ways if w.policy == index]
                info["dc"] = min((w.expiry - coarse) % EXPIRY_MOD for w in ways)
                info["own"] = own
                lanes.append(info)
                continue
            way = ways[slot]
            diff = None if way is None else label - way.label
            if way is None or expired(way) or diff >= 2:
                curr, prev, value = 0, 0, 0
            elif diff == 1:
                curr, prev = 0, way.curr
                value = way.curr - (policy.limit << 10) if policy.kind != "sliding" else None
            else:
                curr, prev = way.curr, way.prev
                value = way.curr
            info.update(curr=curr, prev=prev, diff=diff)
            if policy.kind == "sliding":
                pw = prev_weighted(prev, elapsed, policy.window)
                info["pw"] = pw
                info["allow"] = curr + c + pw <= policy.limit
            else:
                d = drain(policy.kind, elapsed, policy.limit, policy.window)
                info.update(value=value, drain=d)
                info["allow"] = c <= policy.burst and value + (c << 10) <= (policy.burst << 10) + d
            lanes.append(info)

        # Verdict
        allowed = all(x["allow"] if x["slot"] is not None else x["policy"].action != "deny"
                      for x in lanes)
        marked = False
        for x in lanes:
            policy = x["policy"]
            if x["slot"] is None:
                marked |= policy.action == "mark"
                continue
            if policy.kind == "sliding":
                marked |= x["curr"] + c + x["pw"] > policy.soft
        # Update and write back
        for x in lanes:
            policy = x["policy"]
            if x["slot"] is None:
                continue
            if policy.kind == "sliding":
                curr = x["curr"]
                if allowed or policy.count_denied:
                    curr = min(curr + c, COUNT_MAX)
                x["curr_new"] = curr
                stored = curr
            else:
                u, d, cq, bq = x["value"], x["drain"], c << 10, policy.burst << 10
                drained = u <= d
                if allowed:
                    new = d + cq if drained else u + cq
                elif policy.count_denied:
                    new = d + min(c, policy.burst) * 1024 if drained else min(u + cq, d + bq)
                elif drained and x["diff"] == 1:
                    new = d
                else:
                    new = u
                x["value_new"] = new
                stored = new
                if allowed and new - d > policy.soft << 10:
                    marked = True
            expiry = ceil_div(x["start"] + 2 * policy.window, 1 << COARSE) % EXPIRY_MOD
            x["ways"][x["slot"]] = Way(x["key"], x["index"], x["label"], stored,
                                       x.get("prev", 0), expiry)
        verdict = "deny" if not allowed else "mark" if marked else "allow"

        # Retry per tier and the join
        waits = []
        no_time = False
        for x in lanes:
            policy = x["policy"]
            w, e = policy.window, x["elapsed"]
            limit = policy.limit if policy.kind == "sliding" else policy.burst
            if c > limit:
                no_time = True
                waits.append((None, "cost %d above %d" % (c, limit)))
                continue
            if x["slot"] is None and policy.action != "deny":
                waits.append((0, "full, action %s" % policy.action))
                continue
            if x["slot"] is None:
                cands = [(x["dc"] << COARSE) - t % (1 << COARSE)]
                for diff in x["own"]:
                    if diff in (0, 1):
                        cands.append((2 - diff) * w - e)
                wait = min(cands)
                waits.append((wait, "full: min of %s" % cands))
                continue
            if policy.kind == "sliding":
                curr, prev = x["curr_new"], x["prev"]
                h = policy.limit - c - curr
                if h >= prev:
                    waits.append((0, "h %d >= prev %d" % (h, prev)))
                elif h >= 0:
                    a = prev - h
                    lane_ns = lane(w, prev, a)
                    er = min(w, lane_ns)
                    waits.append((max(0, er - e), "h %d < prev %d: d %d a %d lane %d, e %d" % (
                        h, prev, prev, a, lane_ns, e)))
                else:
                    a = curr - (policy.limit - c)
                    lane_ns = lane(w, curr, a)
                    er = min(w, lane_ns)
                    waits.append(((w - e) + er, "h %d < 0: d %d a %d lane %d, W - e %d" % (
                        h, curr, a, lane_ns, w - e)))
            else:
                rate, z = bucket_rate(policy.limit, w)
                nq = x["value_new"] + ((c - policy.burst) << 10)
                eb = 0 if nq <= 0 else scaled(nq, rate, z)
                waits.append((max(0, min(eb, 2 * w) - e), "Uq' %d Nq %d T %d z %d e_b %d, e %d" % (
                    x["value_new"], nq, rate, z, eb, e)))
        if verdict != "deny":
            value, field = 0, 0
        elif no_time:
            value, field = None, NO_TIME
        else:
            value = late + max([wt for wt, _ in waits] + [0])
            field = encode(value)

            # No time when ts plus the decoded field passes 2^64 - 1
            if ts + decode(field) > (1 << 64) - 1:
                field = NO_TIME
        result = dict(name=name, ts=ts, t=t, late=late, verdict=verdict, value=value, field=field,
                      waits=waits, lanes=lanes)
        self.log.append(result)
        return result

    def reset_time(self, x):
        """Reset time of a tier with a way, for checking the engine against older tests."""
        policy = x["policy"]
        if policy.kind == "sliding":
            return policy.window - x["elapsed"]
        rate, z = bucket_rate(policy.limit, policy.window)
        return max(0, scaled(x["value_new"], rate, z) - x["elapsed"])


def show(result):
    value = "no time" if result["value"] is None else "%d ns" % result["value"]
    print("  %-34s ts +%d %s retry %s field 0x%04X (decodes %d)" % (
        result["name"], result["ts"] - ANCHOR, result["verdict"], value, result["field"],
        decode(result["field"])))
    for wait, note in (result["waits"] if result["verdict"] == "deny" else []):
        print("      tier wait %s: %s" % ("none" if wait is None else wait, note))


# Replay a denied request at its timestamp plus the decoded retry on a copy of the rows
def replay_allowed(block, tiers, cost, result, per_call=False):
    import copy
    if result["verdict"] != "deny" or result["field"] == NO_TIME:
        return None
    trial = copy.deepcopy(block)
    again = trial.request(tiers, cost, result["ts"] + decode(result["field"]), per_call)
    return again["verdict"] != "deny"


def check_engine():
    """Reproduce decisions and reset times of two older bucket tests."""
    block = Block()
    block.program(1, Policy(10, 10 * MS, "token", 5, count_denied=True, soft=5))
    block.program(2, Policy(10, 10 * MS, "gcra", 5, count_denied=True, soft=5))
    block.request([(0, 1, "x")], 1, ANCHOR)
    calls = [
        (0, 100, 1, 0, 999_900), (1, 100, 1, 0, 999_900), (0, 101, 1, 0, 1_999_899),
        (1, 101, 1, 0, 1_999_899), (0, 102, 1, 0, 2_999_898), (1, 102, 1, 0, 2_999_898),
        (0, 103, 1, 0, 3_999_897), (1, 103, 1, 0, 3_999_897), (0, 104, 1, 0, 4_999_896),
        (1, 104, 1, 0, 4_999_896), (0, 1_500_000, 3, 2, 4_500_000),
        (1, 1_500_000, 3, 2, 5_000_000), (0, 1_500_001, 1, 2, 4_499_999),
        (1, 1_500_001, 1, 2, 4_999_999), (0, 8_000_000, 7, 2, 5_000_000),
        (1, 8_000_000, 7, 2, 5_000_000), (0, 8_000_001, 1, 2, 4_999_999),
        (1, 8_000_001, 1, 2, 4_999_999), (0, 10_000_001, 1, 0, 3_999_999),
        (1, 10_000_001, 1, 0, 3_999_999), (0, 19_999_999, 2, 0, 1_000_001),
        (1, 19_999_999, 2, 0, 1_999_025)]
    wrong = 0
    for key, offset, cost, verdict, reset in calls:
        result = block.request([(0, key + 1, "k%d" % key)], cost, ANCHOR + offset)
        seen = {"allow": 0, "mark": 1, "deny": 2}[result["verdict"]]
        got = block.reset_time(result["lanes"][0])
        if seen != verdict or got != reset:
            wrong += 1
            print("engine check: key %d at +%d: %s %d, expected %d %d" % (
                key, offset, result["verdict"], got, verdict, reset))
    print("engine check against the count-denied bucket test: %d wrong" % wrong)
    return wrong == 0


def self_test():
    worked = {0: 0x0000, 1023: 0x03FF, 1024: 0x0400, 2047: 0x07FF, 2048: 0x0800, 2049: 0x0801,
              4095: 0x0C00, 10**6: 0x2BA2}
    ok = all(encode(v) == f for v, f in worked.items())
    for dn in range(1 << 23, 1 << 24, 4099):
        y, lz = reciprocal(dn)
        ok &= y * dn <= 1 << 57 and y * dn > (1 << 57) - (1 << 25)
    print("encoding and reciprocal self-test: %s" % ("pass" if ok else "FAIL"))
    return ok


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true", help="self-test and engine check only")
    args = parser.parse_args()
    ok = self_test() and check_engine()
    if args.check or not ok:
        sys.exit(0 if ok else 1)
    import retry_scenarios
    sys.exit(0 if retry_scenarios.run_all() else 1)


if __name__ == "__main__":
    main()
