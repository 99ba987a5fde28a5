#!/usr/bin/env python3
# Time of each part of a CI run

import argparse
import json
import pathlib
import re
import sys

STEP = re.compile(r"^== make (\w+) took (\d+) s$")
TOP_BUILD = re.compile(r"^built (\w+) \((\d+) s\)$")
UNIT_BUILD = re.compile(r"^built test (\w+) for (\w+) \((\d+) s")
PROOF = re.compile(r"^(PASS|FAIL) formal (\S+) \((\d+) s\)$")
MUTANT = re.compile(r"^(PASS|FAIL) mutant (M\d+) .*, (\d+) s\)$")


def table(title, header, rows):
    print(f"\n{title}\n")
    print(".. list-table::\n   :header-rows: 1\n")
    for row in [header] + rows:
        print("\n".join(("   * - " if column == 0 else "     - ") + str(cell)
                        for column, cell in enumerate(row)))


def main():
    parser = argparse.ArgumentParser(description="Tables of the times of a CI run")
    parser.add_argument("log", help="output of .ci/run")
    parser.add_argument("build", help="build folder of the same run")
    parser.add_argument("--longest", type=int, default=20)
    args = parser.parse_args()

    # Read the run's own report
    lines = pathlib.Path(args.log).read_text(errors="replace").splitlines()
    steps = [match.groups() for match in map(STEP.match, lines) if match]
    top_builds = [match.groups() for match in map(TOP_BUILD.match, lines) if match]
    unit_builds = {(name, mode): int(seconds) for name, mode, seconds in
                   (match.groups() for match in map(UNIT_BUILD.match, lines) if match)}
    proofs = [(name, int(seconds)) for _, name, seconds in
              (match.groups() for match in map(PROOF.match, lines) if match)]
    mutants = [(name, int(seconds)) for _, name, seconds in
               (match.groups() for match in map(MUTANT.match, lines) if match)]
    if not steps:
        sys.exit(f"ci-times: no step times in {args.log}")

    table("Steps", ["Step", "Seconds"], [[name, seconds] for name, seconds in steps])

    # Top-level rows of both runners
    build = pathlib.Path(args.build)
    for label, path in (("Verilator", build / "coverage/top/timings.json"),
                        ("simulator", build / "dv/sim/timings.json")):
        if not path.exists():
            sys.exit(f"ci-times: {path} is missing")
        timings = json.loads(path.read_text())
        longest = sorted(timings.items(), key=lambda item: -item[1])[:args.longest]
        table(f"Longest top-level rows, {label} ({len(timings)} rows, "
              f"{sum(timings.values()):.0f} s in all)",
              ["Row", "Seconds"], [[name, seconds] for name, seconds in longest])
    table("Top-level builds, Verilator", ["Build", "Seconds"], [list(item) for item in top_builds])

    # Unit benches: the Verilator build, then every seed in each simulator
    rows = []
    for folder in sorted((build / "test").iterdir()):
        cells = [folder.name]
        for mode in ("verilator", "sim"):
            times = folder / mode / "times"
            seeds = [int(line.split()[1]) for line in times.read_text().split("\n") if line] \
                if times.exists() else []
            cells.append(f"{sum(seeds)} ({len(seeds)} seeds)")
        cells.insert(2, unit_builds.get((folder.name, "verilator"), "-"))
        rows.append(cells)
    table("Unit benches", ["Bench", "Verilator runs, seconds", "Verilator build, seconds",
                           "Simulator runs with compile, seconds"], rows)

    # Compiles: one image a file list and option set in the simulator's cache
    images = len(list((build / "sim-cache").glob("*.image")))
    table("Compiles", ["Kind", "Count"], [
        ["Top-level builds, Verilator", len(top_builds)],
        ["Unit bench builds, Verilator", len(unit_builds)],
        ["Simulator images in the cache (top level and unit benches)", images]])

    table("Proofs", ["Proof", "Seconds"], sorted(proofs, key=lambda item: -item[1]))
    table("Mutant rows", ["Row", "Seconds"], sorted(mutants, key=lambda item: -item[1]))


if __name__ == "__main__":
    main()
