#!/usr/bin/env python3
"""Over-admission of the two-bucket estimate against an exact sliding log."""

import argparse

import numpy as np

COUNT_MAX = (1 << 24) - 1


def reciprocal(window):
    p = window.bit_length() - 1
    return p, ((1 << (p + 32)) - 1) // window


def weighted_prev(window, elapsed, prev):
    p, recip = reciprocal(window)
    q = ((elapsed << (41 - p)) * recip) >> 41
    product = prev * ((1 << 32) - q)
    return -(-product >> 32), -(-product >> 24)


def two_bucket(times, costs, window, limit):
    """Admission by the fixed-point rule, one key, windows from time zero."""
    admitted = np.zeros(len(times), dtype=bool)
    label = 0
    curr = prev = 0
    worst = 0.0
    for index, (t, cost) in enumerate(zip(times, costs)):
        now_label, elapsed = divmod(int(t), window)
        if now_label == label + 1:
            prev, curr = curr, 0
        elif now_label > label + 1:
            prev = curr = 0
        label = now_label
        pw_int, pw_eighths = weighted_prev(window, elapsed, prev)
        worst = max(worst, pw_eighths / 256 - prev * (1 - elapsed / window))
        if curr + cost + pw_int <= limit:
            admitted[index] = True
            curr = min(curr + cost, COUNT_MAX)
    return admitted, worst


def sliding_log(times, costs, window, limit):
    """Admission by an exact log of admitted calls in (t - W, t]."""
    admitted = np.zeros(len(times), dtype=bool)
    log_times = []
    log_costs = []
    start = 0
    total = 0
    for index, (t, cost) in enumerate(zip(times, costs)):
        while start < len(log_times) and log_times[start] <= t - window:
            total -= log_costs[start]
            start += 1
        if total + cost <= limit:
            admitted[index] = True
            log_times.append(t)
            log_costs.append(cost)
            total += cost
    return admitted


def worst_window(times, costs, admitted, window):
    """Largest admitted cost in any interval (t - W, t]."""
    kept_times = times[admitted]
    kept_costs = np.cumsum(np.concatenate(([0], costs[admitted])))
    first = np.searchsorted(kept_times, kept_times - window, side="right")
    last = np.arange(1, len(kept_times) + 1)
    return int((kept_costs[last] - kept_costs[first]).max()) if len(kept_times) else 0


def poisson(rng, window, limit, windows):
    rate = 1.5 * limit / window
    gaps = rng.exponential(1 / rate, int(rate * window * windows * 1.2))
    return np.cumsum(gaps).astype(np.int64)


def on_off(rng, window, limit, windows, longest_gap=1.5):
    times = []
    t = 0.0
    end = window * windows
    while t < end:
        burst = rng.uniform(0.1, 0.6) * window
        rate = 6 * limit / window
        count = rng.poisson(rate * burst)
        times.extend(t + np.sort(rng.uniform(0, burst, count)))
        t += burst + rng.uniform(0.2, longest_gap) * window
    return np.array(times, dtype=np.int64)


def ramp(rng, window, limit, windows):
    end = window * windows
    peak = 3 * limit / window
    times = []
    t = 0.0
    while t < end:
        rate = max(peak * t / end, 0.05 * limit / window)
        t += rng.exponential(1 / rate)
        times.append(t)
    return np.array(times, dtype=np.int64)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--windows", type=int, default=40)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    # Limit of each window length, in calls of cost 1
    windows = [(1_000_000, 100), (1_000_000_000, 1000), (3_600_000_000_000, 2000)]
    traffic = [("poisson", poisson), ("on-off", on_off), ("ramp", ramp)]
    cases = [(name, generate, window, limit) for window, limit in windows for name, generate in traffic]
    print(f"{'traffic':8} {'W ns':>14} {'limit':>6} {'calls':>7} {'two-bucket':>10} "
          f"{'exact log':>9} {'worst window':>12} {'over-admission':>14} {'estimate excess':>15}")
    for name, generate, window, limit in cases:
        times = generate(rng, window, limit, args.windows)
        costs = np.ones(len(times), dtype=np.int64)
        estimate, excess = two_bucket(times, costs, window, limit)
        exact = sliding_log(times, costs, window, limit)
        worst = worst_window(times, costs, estimate, window)
        over = max(0.0, worst / limit - 1)
        print(f"{name:8} {window:>14} {limit:>6} {len(times):>7} {estimate.sum():>10} "
              f"{exact.sum():>9} {worst:>12} {over:>13.1%} {excess:>15.6f}", flush=True)
    print("over-admission is the largest admitted count in any true sliding window above the "
          "limit, reported and not gated")


if __name__ == "__main__":
    main()
