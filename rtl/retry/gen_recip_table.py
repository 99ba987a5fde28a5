#!/usr/bin/env python3
"""Write the reciprocal seed table into ldn_retry_recip.sv.

Entry i holds floor(2^19 / (2i + 513)), the reciprocal at the middle of the
interval of normalized divisors whose eight bits below the leading one equal i.
The table replaces the case items of the function seed_of in place.
"""

import pathlib
import re
import sys

ENTRIES = 256
INDEX_W = 8
SEED_W = 10


def seed(index):
    return (1 << 19) // (2 * index + 513)


def table_lines(indent):
    lines = []
    for index in range(ENTRIES):
        lines.append(f"{indent}{INDEX_W}'d{index}: seed_of = {SEED_W}'d{seed(index)};\n")
    return lines


def main():
    path = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else
                        pathlib.Path(__file__).with_name("ldn_retry_recip.sv"))
    source = path.read_text().splitlines(keepends=True)

    # Find the case statement of seed_of
    start = next(n for n, line in enumerate(source) if "function automatic" in line and "seed_of" in line)
    case = next(n for n in range(start, len(source)) if re.match(r"\s*(unique\s+)?case\b", source[n]))
    end = next(n for n in range(case, len(source)) if re.match(r"\s*endcase\b", source[n]))
    indent = re.match(r"\s*", source[end]).group(0) + "  "

    # Replace the items between the case and endcase lines
    source[case + 1:end] = table_lines(indent)
    path.write_text("".join(source))
    print(f"wrote {ENTRIES} seeds into {path}")


if __name__ == "__main__":
    main()
