#!/usr/bin/env python3
"""Top-level test runner for Loden-RL."""

import argparse
import concurrent.futures
import json
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]

BUILDS = ("default", "1tier", "no_event", "no_stats")

# Option words that mark a row and never reach the test: sim for a row that CI also runs in the
# simulator, regress for a row that only make regress runs
TAGS = ("sim", "regress")

CLOSING_LINE = re.compile(r"^(\d+) passed, (\d+) failed\s*$", re.MULTILINE)

# The error limit lets a run go on past a failed assertion and exit 0, so the log decides
ASSERTION_FAILED = re.compile(r"%Error|Assertion failed")


def read_list(path, only, tagged=None, skipped=None):
    entries = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) < 3:
            sys.exit(f"{path}:{number}: expected test, build and seed")
        name, build, seed = fields[:3]
        if build not in BUILDS:
            sys.exit(f"{path}:{number}: unknown build {build}")
        options = [word for word in fields[3:] if word not in TAGS]
        tags = [word for word in fields[3:] if word in TAGS]
        entry = {"test": name, "build": build, "seed": seed, "options": options, "tags": tags}
        if only and not re.search(only, f"{name} {build} {seed}"):
            continue
        if tagged and tagged not in tags:
            continue
        if skipped and skipped in tags:
            continue
        entries.append(entry)
    return entries


def unmarked(entries, tag):
    """Each test, build and option set that no row marked with the tag runs."""
    marked = [entry for entry in entries if tag in entry["tags"]]
    problems = []
    for test in sorted({entry["test"] for entry in entries}):
        if not any(entry["test"] == test for entry in marked):
            problems.append(f"test {test} has no row marked {tag}")
    for build in BUILDS:
        if any(entry["build"] == build for entry in entries) and \
                not any(entry["build"] == build for entry in marked):
            problems.append(f"build {build} has no row marked {tag}")
    for options in sorted({unplussed(entry) for entry in entries} - {()}):
        if not any(unplussed(entry) == options for entry in marked):
            problems.append(f"options {' '.join(options)} have no row marked {tag}")
    return problems


def unplussed(entry):
    return tuple(option for option in entry["options"] if not option.startswith("+"))


def regress_only(entries):
    """Rows of make regress alone that are marked sim, or that repeat no row that CI runs.

    A row of make regress may differ from the row that it repeats in its plusargs, which is how
    a random row keeps its full length outside CI.
    """
    kept = {(entry["test"], entry["build"], unplussed(entry))
            for entry in entries if "regress" not in entry["tags"]}
    problems = []
    for entry in entries:
        if "regress" not in entry["tags"]:
            continue
        shown = " ".join((entry["build"], entry["seed"]) + tuple(entry["options"]))
        if "sim" in entry["tags"]:
            problems.append(f"test {entry['test']} {shown} is marked both sim and regress")
        if (entry["test"], entry["build"], unplussed(entry)) not in kept:
            problems.append(f"test {entry['test']} {shown} runs only in make regress, "
                            "and CI runs no row of its build and options")
    return problems


def file_list(args, build, out, write=False):
    """One file list holding the testbench and the design of a build."""
    if not args.design:
        return str(ROOT / f"dv/tb/ldn_tb_{build}.f")
    combined = out / f"ldn_tb_{build}.f"
    if not write:
        return str(combined)
    lines = [f"-F {ROOT / 'dv/tb/ldn_tb.f'}", f"-F {pathlib.Path(args.design).resolve()}"]
    if build == "1tier":
        lines.insert(0, "-GNUM_TIERS=1")
    combined.write_text("\n".join(lines) + "\n")
    return str(combined)


def fill(template, values):
    return template.format(**values)


def option_text(args, option):
    """A plusarg in the options column goes to the test unchanged in either simulator."""
    return option if option.startswith("+") else args.option_text.get(option, "")


def run_name(entry):
    return f"{entry['test']}_{entry['build']}_{entry['seed']}"


def build_verilator(args, build, out, jobs):
    # Build every variant with unique X so that a random start state can be asked for at run time.
    # Only the code that runs every cycle is optimized: the one-time code of a whole top level
    # took 13 minutes of one core at -O1 and half a minute without.
    folder = out / f"verilator_{build}"
    command = [
        "verilator", "--binary", "--timing", "--assert", "--timescale", "1ns/1ps",
        "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-initial", "unique", "--x-assign", "unique",
        "--top-module", "ldn_tb", "--Mdir", str(folder), "-j", str(jobs),
        "-MAKEFLAGS", "OPT_FAST=-O1 OPT_GLOBAL=-O1", "-F", file_list(args, build, out),
    ]
    if args.coverage:
        command += ["--coverage-line", "--coverage-user"]
    return command, folder / "Vldn_tb"


def run_one(args, entry, out, binaries):
    name = run_name(entry)
    log = out / "logs" / f"{name}.log"
    values = {
        "test": entry["test"],
        "seed": entry["seed"],
        "build": entry["build"],
        "list": file_list(args, entry["build"], out),
        "root": str(ROOT),
        "out": str(out),
        "options": " ".join(option_text(args, option) for option in entry["options"]),
    }
    if args.simulator == "verilator":
        command = [str(binaries[entry["build"]]), f"+test={entry['test']}",
                   f"+verilator+seed+{entry['seed']}", "+verilator+error+limit+1000"]
        if "random_state" in entry["options"]:
            command.append("+verilator+rand+reset+2")
        if args.coverage:
            command.append(f"+verilator+coverage+file+{out}/coverage/{name}.dat")
        command += [text for option in entry["options"]
                    for text in shlex.split(option_text(args, option))]
    else:
        command = shlex.split(fill(args.run_cmd, values))
    started = time.time()
    try:
        with open(log, "w") as handle:
            result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=args.timeout, cwd=out)
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    text = log.read_text(errors="replace")
    closing = CLOSING_LINE.findall(text)
    passed = (code == 0 and bool(closing) and closing[-1][1] == "0"
              and not ASSERTION_FAILED.search(text))
    database = out / "coverage" / f"{name}.dat"
    if args.coverage and database.exists():
        keep_inventory(out, entry["build"], database)
    if not passed:
        database.unlink(missing_ok=True)
    return entry, name, passed, code, time.time() - started, log


INVENTORY_LOCK = threading.Lock()


def keep_inventory(out, build, database):
    """Keep the first database of each build, pass or fail, as the list of its coverage points.

    Verilator writes every point of the model, hit or not, so make coverage counts the code of
    the build that no run reached without building the design again.
    """
    inventory = out / "inventory" / f"{build}.dat"
    with INVENTORY_LOCK:
        if not inventory.exists():
            shutil.copyfile(database, inventory)


class Slots:
    """Job slots: the one that make gave the runner, and more from make's jobserver.

    Without a jobserver the runner takes up to its job count. With one that it cannot open, as
    under a make older than 4.4, it keeps to its own slot to avoid running more jobs than make
    was given.
    """

    def __init__(self, limit):
        self.limit = limit
        self.own_free = True
        self.fifo = None
        flags = os.environ.get("MAKEFLAGS", "")
        match = re.search(r"--jobserver-auth=fifo:(\S+)", flags)
        if match:
            try:
                self.fifo = os.open(match.group(1), os.O_RDWR | os.O_NONBLOCK)
            except OSError:
                self.fifo = None
        self.shared = self.fifo is not None
        if not self.shared and "--jobserver-auth=" in flags:
            self.limit = 1

    def take(self, running):
        if running >= self.limit:
            return None
        if self.own_free:
            self.own_free = False
            return "own"
        if not self.shared:
            return "free"
        try:
            return os.read(self.fifo, 1) or None
        except BlockingIOError:
            return None

    def give(self, slot):
        if slot == "own":
            self.own_free = True
        elif slot != "free":
            os.write(self.fifo, slot)


def schedule(tasks, slots, report):
    """Run each task in a free slot once the task it waits for is done, in the order given.

    A task whose report returns False takes the tasks that wait for it off the list. The tasks
    that could not start are returned.
    """
    pending = list(tasks)
    done = set()
    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, slots.limit)) as pool:
        while pending or running:
            for task in list(pending):
                if task["after"] is not None and task["after"] not in done:
                    continue
                slot = slots.take(len(running))
                if slot is None:
                    break
                pending.remove(task)
                running[pool.submit(task["run"])] = (task, slot)

            if not running:
                for task in pending:
                    print(f"FAIL {task['key']}, not run, waits for {task['after']}", flush=True)
                return pending

            # Poll, because a slot can come free in make as well as here
            finished, _ = concurrent.futures.wait(
                running, timeout=1, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                task, slot = running.pop(future)
                slots.give(slot)
                done.add(task["key"])
                if not report(task, future.result()):
                    pending = [other for other in pending if other["after"] != task["key"]]
    return []


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default=str(ROOT / "dv/tests/tests.list"))
    parser.add_argument("--out", default=str(ROOT / "build/dv"))
    parser.add_argument("--simulator", default="verilator",
                        help="verilator, or command to use --run-cmd")
    parser.add_argument("--run-cmd", help="run template with {test} {seed} {build} {list} "
                        "{root} {out} {options}")
    parser.add_argument("--option", action="append", default=[],
                        help="NAME=TEXT added to the run for tests that carry option NAME")
    parser.add_argument("--design", help="file list used instead of the design's own")
    parser.add_argument("--only", help="regular expression on 'test build seed'")
    parser.add_argument("--tagged", help="run only the rows that carry this option word (sim)")
    parser.add_argument("--skip-tagged", help="leave out the rows that carry this option word "
                        "(regress)")
    parser.add_argument("--check-tag", help="fail when a test or build has no row with this word")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--results", help="file that gets one verdict line a run")
    parser.add_argument("--label", default="top", help="name prefix of the runs in --results")
    args = parser.parse_args()
    args.option_text = dict(option.split("=", 1) for option in args.option)
    if args.simulator != "verilator" and not args.run_cmd:
        sys.exit("--run-cmd is needed unless the simulator is verilator")

    # Check the marks of the whole list and stop
    if args.check_tag:
        entries = read_list(pathlib.Path(args.list), None)
        ci_rows = [entry for entry in entries if "regress" not in entry["tags"]]
        problems = unmarked(ci_rows, args.check_tag) + regress_only(entries)
        for problem in problems:
            print(f"{args.list}: {problem}")
        count = sum(args.check_tag in entry["tags"] for entry in entries)
        regress = sum("regress" in entry["tags"] for entry in entries)
        print(f"{count} of {len(entries)} rows marked {args.check_tag}, {regress} rows of make "
              f"regress alone, {len(problems)} problems")
        sys.exit(1 if problems else 0)

    entries = read_list(pathlib.Path(args.list), args.only, args.tagged, args.skip_tagged)
    if not entries:
        sys.exit("no test selected")
    out = pathlib.Path(args.out).resolve()
    (out / "logs").mkdir(parents=True, exist_ok=True)
    (out / "coverage").mkdir(parents=True, exist_ok=True)
    (out / "inventory").mkdir(parents=True, exist_ok=True)

    # Stamp the start, from which the mutant run can take the verdicts of the simulator
    (out / "started").touch()

    # Drop the databases of an earlier run
    for stale in [*(out / "coverage").glob("*.dat"), *(out / "inventory").glob("*.dat")]:
        stale.unlink()

    for build in {entry["build"] for entry in entries}:
        file_list(args, build, out, write=True)

    # Start the longest runs first, by the times of the last run
    timings_file = out / "timings.json"
    timings = json.loads(timings_file.read_text()) if timings_file.exists() else {}
    entries.sort(key=lambda entry: -timings.get(run_name(entry), 0.0))

    binaries = {}
    failures = []
    passed = 0
    slots = Slots(args.jobs)
    tasks = []

    if args.simulator == "verilator":
        # Build the variants with the most runs first, each in one slot, and start the runs of
        # a build as soon as it is built
        builds = sorted({entry["build"] for entry in entries},
                        key=lambda build: -sum(entry["build"] == build for entry in entries))
        workers = max(1, min(len(builds), args.build_jobs))
        per_build = 1 if slots.shared else max(1, args.build_jobs // workers)

        # Compile through ccache where it is installed
        environment = dict(os.environ)
        if shutil.which("ccache"):
            environment.setdefault("OBJCACHE", "ccache")
            environment.setdefault("CCACHE_DIR", str(ROOT / "build/ccache"))

        def build_one(build):
            command, binary = build_verilator(args, build, out, per_build)
            binaries[build] = binary
            log = out / "logs" / f"build_{build}.log"
            started = time.time()
            with open(log, "w") as handle:
                result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                                        env=environment)
            return build, result.returncode, time.time() - started, log

        print(f"building {', '.join(builds)} with Verilator, {per_build} jobs each", flush=True)
        tasks += [{"key": f"build {build}", "after": None, "build": build,
                   "run": lambda build=build: build_one(build)} for build in builds]
        openers = {}
        after = lambda entry: f"build {entry['build']}"
    else:
        # Let one run of each image of the simulator compile it before the other runs start,
        # so that the image is compiled once. The shortest run of the image goes first.
        image = lambda entry: (entry["build"], tuple(option for option in entry["options"]
                                                      if not option.startswith("+")))
        openers = {}
        for entry in sorted(entries, key=lambda entry: timings.get(run_name(entry), 0.0)):
            openers.setdefault(image(entry), run_name(entry))
        after = lambda entry: (None if openers[image(entry)] == run_name(entry)
                               else f"run {openers[image(entry)]}")

    opening = set(openers.values())
    runs = [{"key": f"run {run_name(entry)}", "after": after(entry), "entry": entry,
             "run": lambda entry=entry: run_one(args, entry, out, binaries)} for entry in entries]
    tasks += [task for task in runs if run_name(task["entry"]) in opening]
    tasks += [task for task in runs if run_name(task["entry"]) not in opening]

    def report(task, result):
        nonlocal passed
        if "build" in task:
            build, code, seconds, log = result
            if code == 0:
                print(f"built {build} ({seconds:.0f} s)", flush=True)
                return True
            print(f"FAIL build {build} ({seconds:.0f} s), see {log}", flush=True)
            failures.append(f"build {build}")
            return False
        entry, name, ok, code, seconds, log = result
        report.done += 1
        status = "PASS" if ok else "FAIL"
        print(f"[{report.done}/{len(runs)}] {status} {name} ({seconds:.1f} s)"
              + ("" if ok else f" exit {code}, see {log}"), flush=True)
        timings[name] = round(seconds, 1)
        if ok:
            passed += 1
        else:
            failures.append(name)
        return True

    report.done = 0
    failures += [run_name(task["entry"]) for task in schedule(tasks, slots, report)
                 if "entry" in task]
    entries = [entry for entry in entries if f"build {entry['build']}" not in failures]
    timings_file.write_text(json.dumps(timings, indent=1, sort_keys=True) + "\n")

    if args.results:
        kind = "verilator" if args.simulator == "verilator" else "sim"
        lines = [f"FAIL test {args.label}_{name.replace(' ', '_')} {kind}" for name in failures]
        lines += [f"PASS test {args.label}_{entry['test']}_{entry['build']}_{entry['seed']} {kind}"
                  for entry in entries
                  if f"{entry['test']}_{entry['build']}_{entry['seed']}" not in failures]
        pathlib.Path(args.results).parent.mkdir(parents=True, exist_ok=True)
        pathlib.Path(args.results).write_text("\n".join(lines) + "\n")
    print(f"{passed} passed, {len(failures)} failed")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
