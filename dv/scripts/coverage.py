#!/usr/bin/env python3
# Coverage report of the RTL

import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0
ROOT = Path(__file__).resolve().parents[2]
WAIVERS = ROOT / "dv/coverage_waivers.vlt"
COVER_WAIVERS = ROOT / "dv/cover_waivers.txt"
KNOWN_ISSUES = ROOT / "dv/known_issues.txt"


def read_points(path):
    for text in path.read_text(errors="replace").splitlines():
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if match:
            fields = match.group(1).split("\x01")[1:]
            yield dict(field.split("\x02", 1) for field in fields), int(match.group(2))


def read_waivers():
    waivers = []
    for text in WAIVERS.read_text().splitlines():
        match = re.match(r'\s*coverage_off\s+-file\s+"([^"]+)"(?:\s+-lines\s+(\d+)(?:\s*-\s*(\d+))?)?', text)
        if match:
            first = int(match.group(2) or 0)
            last = int(match.group(3) or match.group(2) or 1 << 30)
            waivers.append((match.group(1), first, last))
    return waivers


def read_reasons(path):
    reasons = {}
    for text in path.read_text().splitlines():
        text = text.strip()
        if text and not text.startswith("#"):
            name, _, reason = text.partition(" ")
            reasons[name] = reason.strip()
    return reasons


def cover_name(name, line, label):
    stem = Path(name).stem
    return f"{stem}.{label}" if label and label != "cover" else f"{stem}:{line}"


def source_lines(keys):
    lines = []
    for span in (keys.get("S") or keys["l"]).split(","):
        first, _, last = span.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


def ranges(numbers):
    numbers = sorted(numbers)
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def main():
    out = Path(sys.argv[1] if len(sys.argv) > 1 else "build/coverage").resolve()
    runs = sorted(out.glob("*/seed*.dat")) + sorted(out.glob("top/coverage/*.dat"))
    inventories = sorted(out.glob("top/inventory/*.dat"))
    if not runs:
        print("FAIL no coverage database from any test")
        return 1

    # Count the Verilator runs that failed, whose databases the runners discard
    known = read_reasons(KNOWN_ISSUES)
    failed_runs = []
    for verdicts in sorted((out.parent / "results/test").glob("*.verilator.res")):
        for text in verdicts.read_text().splitlines():
            fields = text.split()
            if len(fields) >= 3 and fields[0] == "FAIL" and fields[2] not in known:
                failed_runs.append(" ".join(fields[2:]))
    print(f"merging {len(runs)} test databases and {len(inventories)} build inventories")

    # Zero the counts of the inventories, which only list the points of each shipped build
    zero = out / "zero"
    zero.mkdir(exist_ok=True)
    for inventory in inventories:
        text = re.sub(r"' \d+$", "' 0", inventory.read_text(errors="replace"), flags=re.M)
        (zero / inventory.name).write_text(text)

    # Merge and annotate
    merged = out / "merged.dat"
    inputs = [str(path) for path in runs] + [str(zero / path.name) for path in inventories]
    subprocess.run(["verilator_coverage", "--write", str(merged)] + inputs, check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), str(merged)],
                   check=True, stdout=subprocess.DEVNULL)

    # Fold instances and parameter sets of one source point together, skipping waived points
    waivers = read_waivers()
    line_hit = defaultdict(dict)
    branch_hit = defaultdict(dict)
    cover_count = defaultdict(int)
    for keys, count in read_points(merged):
        path = Path(keys["f"])
        path = (ROOT / path if not path.is_absolute() else path).resolve()
        name = str(path.relative_to(ROOT)) if path.is_relative_to(ROOT) else str(path)
        if any(fnmatch.fnmatch(name, pattern) and first <= int(keys["l"]) <= last
               for pattern, first, last in waivers):
            continue
        if keys["t"] not in ("line", "branch"):
            cover_count[(name, int(keys["l"]), keys.get("o", ""))] += count
            continue
        if not name.startswith("rtl/"):
            continue
        for line in source_lines(keys):
            line_hit[name][line] = line_hit[name].get(line, False) or count > 0
        if keys["t"] == "branch":
            arm = (int(keys["l"]), int(keys["n"]), keys.get("o", ""))
            branch_hit[name][arm] = branch_hit[name].get(arm, False) or count > 0

    # Sum by file, by unit and in total
    rows = []
    totals = defaultdict(lambda: [0, 0, 0, 0])
    for name in sorted(set(line_hit) | set(branch_hit)):
        figures = [sum(line_hit[name].values()), len(line_hit[name]),
                   sum(branch_hit[name].values()), len(branch_hit[name])]
        rows.append((name, figures))
        for group in (str(Path(name).parent), "total"):
            totals[group] = [a + b for a, b in zip(totals[group], figures)]

    def row(name, figures):
        line_hits, lines, branch_hits, branches = figures
        return (f"{name:44} {line_hits:>5}/{lines:<5} {percent(line_hits, lines)}   "
                f"{branch_hits:>5}/{branches:<5} {percent(branch_hits, branches)}")

    def header(title):
        return f"{title:44} {'Lines':>18}   {'Branches':>18}"

    report = [header("File")] + [row(name, figures) for name, figures in rows]
    report += ["", header("Unit")]
    report += [row(name, figures) for name, figures in sorted(totals.items()) if name != "total"]
    report += [row("total", totals["total"])]

    # List what no test reached
    report.append("\nNot covered")
    for name, _ in rows:
        lines = [line for line, hit in line_hit[name].items() if not hit]
        arms = [f"{line} {comment}" for (line, _, comment), hit in sorted(branch_hit[name].items())
                if not hit]
        if lines or arms:
            report.append(f"{name}\n  lines: {ranges(lines) or '-'}\n  branches: {', '.join(arms) or '-'}")

    # List every cover point with its count, folding instances and builds together
    waived = read_reasons(COVER_WAIVERS)
    points = defaultdict(int)
    for (name, line, label), count in cover_count.items():
        points[cover_name(name, line, label)] += count
    missed_covers = [point for point, count in sorted(points.items()) if count == 0 and point not in waived]
    unknown_waivers = sorted(set(waived) - set(points))
    hit = sum(1 for count in points.values() if count > 0)
    report.append(f"\nCover points: {hit} of {len(points)} hit, {len(waived)} waived")
    for point, count in sorted(points.items()):
        note = ""
        if point in waived:
            note = f"  waived: {waived[point]}" + (" (hit anyway)" if count else "")
        elif count == 0:
            note = "  never hit"
        report.append(f"  {point:48} {count:>10}{note}")
    report += [f"  waiver names no cover point: {point}" for point in unknown_waivers]
    (out / "report.txt").write_text("\n".join(report) + "\n")

    # Judge the totals against the target
    failed = 0
    line_hits, lines, branch_hits, branches = totals["total"]
    for kind, reached, total in (("lines", line_hits, lines), ("branches", branch_hits, branches)):
        good = total > 0 and 100.0 * reached >= TARGET * total
        failed += not good
        print(f"{'PASS' if good else 'FAIL'} {kind} {percent(reached, total).strip()} of {total}, "
              f"target {TARGET:.0f}%")
    if missed_covers:
        failed += 1
        print(f"FAIL {len(missed_covers)} cover points never hit and not waived: {', '.join(missed_covers)}")
    else:
        print(f"PASS cover points: {hit} of {len(points)} hit, the rest waived")
    if unknown_waivers:
        failed += 1
        print(f"FAIL cover waivers name no cover point: {', '.join(unknown_waivers)}")
    if failed_runs:
        failed += 1
        print(f"FAIL {len(failed_runs)} Verilator runs failed: {', '.join(failed_runs[:10])}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
