#!/usr/bin/env python3
"""Retry field of denied calls against the real-valued earliest time."""

import argparse
import sys

import numpy as np

from bucket_accuracy import FRACTION, drain
from sliding_accuracy import COUNT_MAX, on_off, poisson, ramp, weighted_prev

NO_TIME = 0xFFFF


def reciprocal(divisor):
    """Y with 2^57 (1 - 2^-32) < Y x dn <= 2^57, and the normalizing shift."""
    shift = 23 - (divisor.bit_length() - 1)
    normal = divisor << shift
    index = (normal >> 15) - 256
    seed = (1 << 19) // (2 * index + 513)
    first = (seed * ((1 << 34) - normal * seed)) >> 23
    return (first * ((1 << 44) - normal * first)) >> 29, shift


def lane(window, divisor, excess):
    recip, shift = reciprocal(divisor)
    scale = 62 - shift
    return -(-(window * (32 * excess + 1) * recip) >> scale)


def encode(wait):
    if wait < 2048:
        return wait
    top = wait.bit_length() - 1
    exponent = top - 9
    mantissa = -(-wait >> (top - 10))
    if mantissa == 2048:
        exponent += 1
        mantissa = 1024
    if exponent > 63 or (exponent == 63 and mantissa == 2047):
        return NO_TIME
    return exponent << 10 | (mantissa - 1024)


def decode(field):
    exponent, fraction = field >> 10, field & 1023
    return fraction if exponent == 0 else (1024 + fraction) << (exponent - 1)


def ceil_div(numerator, denominator):
    return -(-numerator // denominator)


def bucket_rate(window, limit):
    shift = 31 + limit.bit_length() - window.bit_length()
    if shift >= 0:
        return ceil_div(window << shift, limit), shift
    return ceil_div(window, limit << -shift), shift


class Sliding:
    """Two-bucket tier of one key, windows from time zero."""

    kind = "sliding"

    def __init__(self, window, limit, count_denied):
        self.window = window
        self.limit = limit
        self.count_denied = count_denied
        self.label = 0
        self.curr = 0
        self.prev = 0

    def copy(self):
        other = Sliding(self.window, self.limit, self.count_denied)
        other.label, other.curr, other.prev = self.label, self.curr, self.prev
        return other

    def call(self, t, cost):
        """Decide and update, returning the verdict and the wait from t and its bound."""
        label, elapsed = divmod(t, self.window)
        if label == self.label + 1:
            self.prev, self.curr = self.curr, 0
        elif label > self.label + 1:
            self.prev = self.curr = 0
        self.label = label
        pw_int, _ = weighted_prev(self.window, elapsed, self.prev)
        allowed = self.curr + cost + pw_int <= self.limit
        if allowed or self.count_denied:
            self.curr = min(self.curr + cost, COUNT_MAX)
        if allowed:
            return True, None
        return False, self.wait(elapsed, cost)

    def wait(self, elapsed, cost):
        """Wait, closeness bound and real-valued earliest wait, None for no time."""
        if cost > self.limit:
            return None
        window = self.window
        headroom = self.limit - cost - self.curr
        if headroom >= self.prev:
            return 0, 0, 0.0
        if headroom >= 0:
            divisor, excess, offset = self.prev, self.prev - headroom, 0
        else:
            divisor, excess, offset = self.curr, -headroom, window - elapsed
        reach = min(window, lane(window, divisor, excess))
        bound = ceil_div(window * (32 * excess + 1), 32 * divisor)
        earliest = min(window, window * excess / divisor)
        if offset:
            return offset + reach, offset + bound, offset + earliest
        return max(0, reach - elapsed), max(0, bound - elapsed), max(0.0, earliest - elapsed)


class Bucket:
    """Token bucket or GCRA tier of one key with a way, windows from time zero."""

    def __init__(self, kind, window, limit, burst, count_denied):
        self.kind = kind
        self.window = window
        self.limit = limit
        self.burst = burst
        self.count_denied = count_denied
        self.rate, self.shift = bucket_rate(window, limit)
        self.label = None
        self.stored = 0

    def copy(self):
        other = Bucket(self.kind, self.window, self.limit, self.burst, self.count_denied)
        other.label, other.stored = self.label, self.stored
        return other

    def call(self, t, cost):
        label, elapsed = divmod(t, self.window)
        d = drain(self.kind, self.window, self.limit, elapsed)
        distance = 2 if self.label is None else label - self.label
        previous = distance == 1
        value = 0 if distance >= 2 else self.stored - (self.limit << FRACTION) if previous else self.stored
        scaled_cost = cost << FRACTION
        scaled_burst = self.burst << FRACTION
        allowed = cost <= self.burst and value + scaled_cost <= scaled_burst + d
        drained = value <= d

        # Update as the decision table of the specification gives
        if allowed:
            value = d + scaled_cost if drained else value + scaled_cost
        elif self.count_denied:
            value = d + min(cost, self.burst) * (1 << FRACTION) if drained else min(value + scaled_cost, d + scaled_burst)
        elif drained and previous:
            value = d
        self.stored = value
        self.label = label
        if allowed:
            return True, None
        return False, self.wait(elapsed, cost)

    def wait(self, elapsed, cost):
        if cost > self.burst:
            return None
        need = self.stored + ((cost - self.burst) << FRACTION)
        if need <= 0:
            return 0, 0, 0.0
        scale = self.shift + FRACTION
        reach = min(2 * self.window, ceil_div(need * self.rate, 1 << scale))
        bound = ceil_div(((32 * need) + (1 << FRACTION)) * self.window, (32 << FRACTION) * self.limit)
        earliest = min(2 * self.window, need * self.window / (self.limit << FRACTION))
        return max(0, reach - elapsed), max(0, bound - elapsed), max(0.0, earliest - elapsed)


def run(tier, times, costs, late_times):
    """Excess of every checked retry in ns, and the failures of its promises."""
    excess = []
    failures = []
    now = 0
    for index, (ts, cost) in enumerate(zip(times, costs)):
        ts = int(ts) - int(late_times[index])
        t = max(ts, now)
        now = t
        allowed, result = tier.call(t, cost)
        if allowed or result is None:
            continue
        wait, bound, earliest = result
        late = t - ts
        field = encode(late + wait)
        where = f"call {index} ts {ts} ts_eff {t} cost {cost}"
        if field == NO_TIME:
            failures.append(f"{where}: wait {late + wait} beyond the field")
            continue
        shown = decode(field)

        # Promises: the bound, the rounding, and the same call allowed at ts + retry
        if wait > bound:
            failures.append(f"{where}: wait {wait} above the bound {bound}")
        if not late + wait <= shown < (late + wait) * (1 + 2**-10) + 1:
            failures.append(f"{where}: field {field:04x} decodes to {shown} for a wait of {late + wait}")
        if not tier.copy().call(max(ts + shown, t), cost)[0]:
            failures.append(f"{where}: replay at ts + {shown} denied")
        excess.append((shown - (late + earliest), wait - earliest))
    return np.array(excess).reshape(-1, 2), failures


def summary(excess, window, limit):
    if len(excess) == 0:
        return "-"
    interval = window / limit
    field, wait = excess[:, 0], excess[:, 1]
    figures = [field.mean(), np.percentile(field, 99), field.max()]
    return (" ".join(f"{value:>12.1f}" for value in figures) + " "
            + " ".join(f"{value / interval:>9.5f}" for value in figures)
            + f" {wait.max():>12.1f}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--windows", type=int, default=12)
    parser.add_argument("--late", type=float, default=0.05, help="share of calls sent late")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    # Window lengths and limits, with tiers of both lane types
    windows = [(1_000_000, 100), (1_000_000, 20_000), (1_000_000_000, 1000), (3_600_000_000_000, 2000)]
    traffic = [("poisson", poisson), ("on-off", on_off), ("ramp", ramp)]
    tiers = [
        ("sliding", lambda w, l: Sliding(w, l, False)),
        ("sliding+cd", lambda w, l: Sliding(w, l, True)),
        ("token", lambda w, l: Bucket("token", w, l, max(1, l // 10), False)),
        ("gcra", lambda w, l: Bucket("gcra", w, l, max(1, l // 10), True)),
    ]
    print(f"{'traffic':8} {'tier':10} {'W ns':>14} {'limit':>8} {'calls':>7} {'checked':>7} "
          f"{'mean ns':>12} {'p99 ns':>12} {'max ns':>12} {'mean':>9} {'p99':>9} {'max':>9} "
          f"{'unrounded':>12}")
    failed = []
    for window, limit in windows:
        for name, generate in traffic:
            # Keep the high-rate case to a few windows
            count = args.windows if limit < 10_000 else 3
            times = generate(rng, window, limit, count)
            costs = rng.integers(1, 4, len(times))
            interval = window / limit
            late_times = np.where(rng.random(len(times)) < args.late,
                                  rng.integers(0, int(3 * interval) + 2, len(times)), 0)
            for tier_name, make in tiers:
                excess, failures = run(make(window, limit), times, costs.tolist(), late_times)
                print(f"{name:8} {tier_name:10} {window:>14} {limit:>8} {len(times):>7} {len(excess):>7} "
                      f"{summary(excess, window, limit)}", flush=True)
                failed += [f"{name} {tier_name} W={window} limit={limit} {text}" for text in failures]
    print("excess is the decoded retry less the real-valued earliest wait from ts, in ns and in "
          "calls' worth of time (W / limit). unrounded is the largest excess of the wait before "
          "the field's rounding, in ns. Every checked retry must be allowed when replayed at "
          "ts + retry and stay within its real-valued bound.")
    for line in failed[:20]:
        print(f"FAIL {line}")
    if len(failed) > 20:
        print(f"FAIL and {len(failed) - 20} more")
    print(f"{'FAIL' if failed else 'PASS'} retry accuracy, {len(failed)} broken promises")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
