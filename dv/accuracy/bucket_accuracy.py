#!/usr/bin/env python3
"""Fixed-point token bucket and GCRA against their exact forms."""

import argparse
import math
import sys

import numpy as np

from sliding_accuracy import on_off, poisson, ramp

FRACTION = 10
LIMIT_MAX = (1 << 24) - 1
COST_MAX = (1 << 16) - 1
WINDOW_MIN = 1_000_000
WINDOW_MAX = 3_600_000_000_000
TYPES = ("token", "gcra")


def anchored(times, window):
    """Label and elapsed of every call, and the count of restarts."""
    label = start = now = restarts = 0
    labels = []
    elapsed = []
    for t in times:
        # Move the anchor to the window of now
        steps = (now - start) // window
        label += steps
        start += steps * window

        # Restart after a gap of four windows
        if t >= start + 4 * window:
            label += 3
            start = t
            restarts += 1

        offset, rest = divmod(t - start, window)
        labels.append(label + offset)
        elapsed.append(rest)
        now = t
    return labels, elapsed, restarts


def drain(kind, window, limit, elapsed):
    """D in units of 2^-10, the exact floor on the type's grid."""
    if kind == "token":
        return (elapsed * limit // window) << FRACTION
    return (elapsed * limit << FRACTION) // window


class ExactToken:
    """Token bucket with one token at every instant k x W / limit."""

    def __init__(self, window, limit, burst):
        self.window = window
        self.limit = limit
        self.burst = burst
        self.tokens = burst
        self.grid = None

    def advance(self, t, label, elapsed):
        grid = label * self.limit + elapsed * self.limit // self.window
        if self.grid is not None:
            self.tokens = min(self.burst, self.tokens + grid - self.grid)
        self.grid = grid

    def conforms(self, t, cost):
        return cost <= self.burst and cost <= self.tokens

    def just_above(self, t, cost):
        return False

    def take(self, t, cost):
        self.tokens -= cost

    def level(self, t):
        return self.burst - self.tokens, 1


class ExactGcra:
    """GCRA with the theoretical arrival time held as TAT x limit."""

    def __init__(self, window, limit, burst):
        self.window = window
        self.limit = limit
        self.burst = burst
        self.arrival = 0

    def advance(self, t, label, elapsed):
        pass

    def conforms(self, t, cost):
        lead = max(0, self.arrival - t * self.limit)
        return cost <= self.burst and lead + cost * self.window <= self.burst * self.window

    def just_above(self, t, cost):
        """The level plus the cost above B by less than 2^-10 of a call."""
        lead = max(0, self.arrival - t * self.limit)
        excess = lead + (cost - self.burst) * self.window
        return 0 < excess and excess << FRACTION < self.window

    def take(self, t, cost):
        self.arrival = max(self.arrival, t * self.limit) + cost * self.window

    def level(self, t):
        return max(0, self.arrival - t * self.limit), self.window


EXACT = {"token": ExactToken, "gcra": ExactGcra}


def exact_run(kind, calls, window, limit, burst):
    """Admission by the exact form alone."""
    bucket = EXACT[kind](window, limit, burst)
    admitted = []
    for t, label, elapsed, cost in calls:
        bucket.advance(t, label, elapsed)
        allowed = bucket.conforms(t, cost)
        if allowed:
            bucket.take(t, cost)
        admitted.append(allowed)
    return admitted


class Tally:
    def __init__(self):
        self.early = 0
        self.late = 0
        self.apart = 0
        self.outside = 0
        self.lowest = 0.0
        self.highest = 0.0
        self.first = None
        self.rolled = 0
        self.stale = 0

    def level(self, kind, fixed, exact, where):
        numerator, denominator = exact
        difference = fixed * denominator - (numerator << FRACTION)
        scale = denominator << FRACTION
        self.lowest = min(self.lowest, difference / scale)
        self.highest = max(self.highest, difference / scale)

        # A token-bucket level is exact, and a GCRA level within 2^-10 of a call either way
        if (kind == "token" and difference != 0) or abs(difference) >= denominator:
            self.outside += 1
            self.note(f"level {difference / scale:+.6f} calls from exact {where}")

    def decision(self, kind, allowed, exact, t, cost, where):
        """A GCRA call may be admitted early only just above B, and nothing else may differ."""
        conforms = exact.conforms(t, cost)
        if allowed == conforms:
            return
        if allowed:
            self.early += 1
        else:
            self.late += 1
        if not (allowed and exact.just_above(t, cost)):
            self.apart += 1
            self.note(f"{where} {'admitted' if allowed else 'denied'}, exact form "
                      f"{'denies' if allowed else 'conforms'}")

    def note(self, text):
        if self.first is None:
            self.first = text


def fixed_run(kind, calls, window, limit, burst, tally):
    """Admission by the fixed-point rule, the exact form following its decisions."""
    exact = EXACT[kind](window, limit, burst)
    admitted = []
    stored = 0
    stored_label = None
    for index, (t, label, elapsed, cost) in enumerate(calls):
        d = drain(kind, window, limit, elapsed)

        # Roll the entry into the request's window
        distance = 2 if stored_label is None else label - stored_label
        previous = distance == 1
        if distance >= 2:
            value = 0
            tally.stale += stored_label is not None
        elif previous:
            value = stored - (limit << FRACTION)
            tally.rolled += 1
        else:
            value = stored

        # Decide
        scaled_cost = cost << FRACTION
        allowed = cost <= burst and value + scaled_cost <= (burst << FRACTION) + d
        drained = value <= d

        # Compare with the exact form on the same history
        exact.advance(t, label, elapsed)
        tally.level(kind, max(0, value - d), exact.level(t), f"before call {index}")
        tally.decision(kind, allowed, exact, t, cost, f"call {index} at {t} ns")

        # Update
        if allowed:
            stored = d + scaled_cost if drained else value + scaled_cost
            exact.take(t, cost)
        elif drained and previous:
            stored = d
        else:
            stored = value
        stored_label = label
        if not 0 <= stored < (limit + burst) << FRACTION:
            tally.outside += 1
            tally.note(f"U of {stored} at or above limit + B after call {index}")
        tally.level(kind, max(0, stored - d), exact.level(t), f"after call {index}")
        admitted.append(allowed)
    return admitted


def log_uniform(rng, low, high):
    return int(min(high, max(low, round(math.exp(rng.uniform(math.log(low), math.log(high)))))))


def parameters(rng, count):
    """Corners of W, limit and B, then random draws."""
    sets = [
        (WINDOW_MIN, 1, 1),
        (WINDOW_MIN, LIMIT_MAX, 1),
        (WINDOW_MIN, LIMIT_MAX, LIMIT_MAX),
        (WINDOW_MAX, 1, 1),
        (WINDOW_MAX, LIMIT_MAX, 1),
        (WINDOW_MAX, LIMIT_MAX, LIMIT_MAX),
        (1 << 20, LIMIT_MAX, 1 << 23),
        ((1 << 21) - 1, 1 << 23, 1 << 12),
        ((1 << 41) - 1, LIMIT_MAX, 100),
        (1 << 41, 1000, 10),
        (1_000_000_000, 1000, 1000),
        (1_000_000_000, 10, 3),
    ]
    while len(sets) < count:
        limit = log_uniform(rng, 1, LIMIT_MAX)
        sets.append((log_uniform(rng, WINDOW_MIN, WINDOW_MAX), limit, log_uniform(rng, 1, limit)))
    return sets


def traffic(rng, generate, window, limit, burst, calls_per_unit):
    """Times and costs of one run, aimed at the refill rate."""
    # Draw unit costs or costs up to the burst, a few of them above it
    if rng.random() < 0.5:
        cost_top = 1
    else:
        cost_top = min(burst, COST_MAX, max(1, limit // 50))
    refill = limit / ((1 + cost_top) / 2)

    # Shrink the time unit below W where a window holds too many calls
    unit_limit = min(refill, calls_per_unit)
    unit = window * unit_limit / refill
    units = min(400, 40 * calls_per_unit / unit_limit)
    times = generate(rng, unit, unit_limit, units)

    # Place a short run across a window boundary
    span = int(times[-1]) if len(times) else 0
    if span < 2 * window:
        times = times + window - int(rng.integers(0, min(span, window) + 1))
    else:
        times = times + int(rng.integers(0, window))

    costs = rng.integers(1, cost_top + 1, len(times))
    if cost_top > 1 and burst < COST_MAX:
        costs[rng.random(len(times)) < 0.01] = burst + 1
    return times.tolist(), costs.tolist(), span / window


def percent(part, whole):
    return f"{100 * part / whole:.4f}%" if whole else "-"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sets", type=int, default=72, help="parameter sets per traffic shape")
    parser.add_argument("--calls", type=int, default=300, help="calls per time unit at the refill rate")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    shapes = [("poisson", poisson), ("on-off", lambda *a: on_off(*a, longest_gap=5.0)), ("ramp", ramp)]
    sets = parameters(rng, args.sets)
    rows = []
    failed = []
    for name, generate in shapes:
        totals = {kind: dict(calls=0, exact=0, fixed=0, over=0, under=0, tally=Tally()) for kind in TYPES}
        spans = []
        restarted = 0
        for window, limit, burst in sets:
            times, costs, span = traffic(rng, generate, window, limit, burst, args.calls)
            spans.append(span)
            labels, elapsed, restarts = anchored(times, window)
            restarted += restarts
            calls = list(zip(times, labels, elapsed, costs))
            for kind in TYPES:
                total = totals[kind]
                tally = Tally()
                fixed = sum(fixed_run(kind, calls, window, limit, burst, tally))
                exact = sum(exact_run(kind, calls, window, limit, burst))

                # Sum the run into its row
                total["calls"] += len(calls)
                total["exact"] += exact
                total["fixed"] += fixed
                total["over"] += max(0, fixed - exact)
                total["under"] += max(0, exact - fixed)
                row_tally = total["tally"]
                row_tally.early += tally.early
                row_tally.late += tally.late
                row_tally.apart += tally.apart
                row_tally.outside += tally.outside
                row_tally.lowest = min(row_tally.lowest, tally.lowest)
                row_tally.highest = max(row_tally.highest, tally.highest)
                row_tally.rolled += tally.rolled
                row_tally.stale += tally.stale
                if tally.first:
                    failed.append(f"{name} {kind} W={window} limit={limit} B={burst}: {tally.first}")
        gcra = totals["gcra"]
        print(f"{name:8} {len(sets)} runs, {gcra['calls']} calls, {min(spans):.3g} to {max(spans):.3g} "
              f"windows each, GCRA entries {gcra['tally'].rolled} one window old and "
              f"{gcra['tally'].stale} older, {restarted} restarts", flush=True)
        rows += [(name, kind, totals[kind]) for kind in TYPES]

    # Print the table
    print()
    print(f"{'traffic':8} {'type':6} {'calls':>8} {'exact':>8} {'fixed':>8} {'over':>6} {'over %':>8} "
          f"{'under':>6} {'under %':>8} {'early':>6} {'late':>6} {'apart':>6} {'level':>6} "
          f"{'level min':>10} {'level max':>10}")
    for name, kind, total in rows:
        tally = total["tally"]
        print(f"{name:8} {kind:6} {total['calls']:>8} {total['exact']:>8} {total['fixed']:>8} "
              f"{total['over']:>6} {percent(total['over'], total['exact']):>8} "
              f"{total['under']:>6} {percent(total['under'], total['exact']):>8} "
              f"{tally.early:>6} {tally.late:>6} {tally.apart:>6} {tally.outside:>6} "
              f"{tally.lowest:>10.6f} {tally.highest:>10.6f}")
    print("early and late count calls admitted where the exact form denies and denied where it "
          "conforms, on the same history. apart counts all of these except GCRA calls admitted "
          "where the exact level plus the cost is above B by less than 2^-10 of a call. level "
          "counts token-bucket levels off the exact level and GCRA levels 2^-10 of a call or more "
          "from it. apart and level must be 0.")

    # List the first failures, one per run
    for line in failed[:20]:
        print(f"FAIL {line}")
    if len(failed) > 20:
        print(f"FAIL and {len(failed) - 20} more runs")
    print(f"{'FAIL' if failed else 'PASS'} bucket accuracy, {len(failed)} runs out of bounds")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
