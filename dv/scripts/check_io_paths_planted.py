#!/usr/bin/env python3
# Input-to-output check against paths planted in a copy of the design

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

# Each plant replaces one line of the copy and must be reported as its input-output pair. The
# second one restores the old rst_n term on a ready, so that the check is seen to allow no input.
PLANTS = [
    ("top/ldn_top.sv",
     "  assign m_dec_tvalid = port_open[PORT_DEC] && !dec_empty;",
     "  assign m_dec_tvalid = (port_open[PORT_DEC] && !dec_empty) || s_req_tvalid;",
     ("s_req_tvalid", "m_dec_tvalid")),
    ("top/ldn_top.sv",
     "  assign s_axil_awready = port_open[PORT_AXIL] && axil.awready;",
     "  assign s_axil_awready = rst_n && port_open[PORT_AXIL] && axil.awready;",
     ("rst_n", "s_axil_awready")),
]

PAIR_LINE = re.compile(r"^io-paths: (FAIL|allowed) (\S+) -> (\S+) \(\d+ output bits\)$")
SUMMARY_LINE = re.compile(r"^io-paths: (\d+) input-output pairs, (\d+) not allowed$")


def parse_args():
    parser = argparse.ArgumentParser(description="Fail unless the input-to-output check "
                                     "reports every path planted in a copy of the RTL")
    parser.add_argument("--top", required=True)
    parser.add_argument("--list", required=True, help="file list of the build, inside rtl/")
    parser.add_argument("--rtl", default="rtl", help="folder copied, holding the file lists")
    parser.add_argument("--work", required=True, help="folder for the copy and the check")
    return parser.parse_args()


def plant(copy):
    for relative, line, planted, pair in PLANTS:
        path = copy / relative
        lines = path.read_text().split("\n")
        matches = [index for index, text in enumerate(lines) if text == line]
        if len(matches) != 1:
            print(f"io-paths-planted: {relative} holds the line {len(matches)} times, "
                  f"expected once: {line.strip()}")
            return False
        lines[matches[0]] = planted
        path.write_text("\n".join(lines))
        print(f"io-paths-planted: planted {pair[0]} -> {pair[1]} in {relative}")
    return True


def main():
    args = parse_args()
    work = Path(args.work)
    rtl = Path(args.rtl)
    copy = work / "rtl"
    file_list = Path(args.list)

    # Copy the RTL and plant the paths
    if copy.exists():
        shutil.rmtree(copy)
    work.mkdir(parents=True, exist_ok=True)
    shutil.copytree(rtl, copy)
    print(f"io-paths-planted: copied {rtl} to {copy}")
    if not plant(copy):
        return 1

    # Run the check on the copy
    command = [sys.executable, str(Path(__file__).with_name("check_io_paths.py")),
               "--top", args.top,
               "--list", str(copy / file_list.relative_to(rtl)),
               "--sim-list", str(copy / "ldn_sim.f"),
               "--work", str(work / "check")]
    print("io-paths-planted: running " + " ".join(command))
    result = subprocess.run(command, capture_output=True, text=True)
    output = result.stdout + result.stderr
    print(output, end="")

    # Collect the reported pairs
    reported = set()
    summary = None
    for text in output.splitlines():
        match = PAIR_LINE.match(text)
        if match and match.group(1) == "FAIL":
            reported.add((match.group(2), match.group(3)))
        match = SUMMARY_LINE.match(text)
        if match:
            summary = (int(match.group(1)), int(match.group(2)))

    # Pass only on a finished walk that failed on exactly the planted pairs
    expected = {pair for _, _, _, pair in PLANTS}
    if summary is None:
        print("io-paths-planted: the check did not finish its walk")
        return 1
    if result.returncode == 0:
        print("io-paths-planted: the check passed the planted design")
        return 1
    missed = sorted(expected - reported)
    extra = sorted(reported - expected)
    for source, output_port in missed:
        print(f"io-paths-planted: planted path {source} -> {output_port} not reported")
    for source, output_port in extra:
        print(f"io-paths-planted: path {source} -> {output_port} reported but not planted")
    if missed or extra or summary != (len(expected), len(expected)):
        return 1
    print(f"io-paths-planted: every one of the {len(expected)} planted paths reported, "
          "and no other")
    return 0


if __name__ == "__main__":
    sys.exit(main())
