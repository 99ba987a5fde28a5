#!/usr/bin/env python3
# Register header, testbench map and register file against the specification

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
SPEC = ROOT / "doc/interface.rst"
HEADER = ROOT / "include/ldn_regs.h"
PACKAGE = ROOT / "dv/tb/ldn_regs_pkg.sv"
REGISTER_FILE = [ROOT / "rtl/csr/ldn_csr_pkg.sv", ROOT / "rtl/csr/ldn_csr_global.sv"]

WINDOWS = {"Global": ("", "GLOBAL", "GLOBAL"), "Ingress": ("ING_", "INGRESS", "INGRESS"),
           "Classification": ("CLS_", "CLASSIFY", "CLS"), "Policies": ("POL_", "POLICY", "POL"),
           "Counters": ("CTR_", "COUNTER", "CTR"), "Events": ("EVT_", "EVENT", "EVT"),
           "Statistics": ("STAT_", "STATS", "STAT")}
INDEX_RANGE = {"t": range(3), "i": range(16), "j": range(6), "w": range(4)}

# Registers whose header fields sit under another name
FIELD_PREFIX = {"IRQ_STATUS": "LDN_IRQ", "IRQ_ENABLE": "LDN_IRQ"}

# Coded values: the words of the specification and the names in the header and package
CODES = [(None, r"(\d) sliding window,", "LDN_POL_FLAGS_TYPE_SLIDING", "POLICY_SLIDING"),
         (None, r"(\d) token bucket,", "LDN_POL_FLAGS_TYPE_TOKEN", "POLICY_TOKEN"),
         (None, r"(\d) GCRA, \d reserved", "LDN_POL_FLAGS_TYPE_GCRA", "POLICY_GCRA"),
         (None, r"\d GCRA, (\d) reserved", None, "POLICY_RESERVED"),
         (None, r"(\d) allow, \d mark, \d deny", "LDN_POL_FLAGS_ACTION_ALLOW", None),
         (None, r"\d allow, (\d) mark, \d deny", "LDN_POL_FLAGS_ACTION_MARK", None),
         (None, r"\d allow, \d mark, (\d) deny", "LDN_POL_FLAGS_ACTION_DENY", None),
         ("CLS_CMD", r"(\d) way 0", "LDN_CLS_CMD_TARGET_WAY0", "CLS_TARGET_WAY0"),
         ("CLS_CMD", r"(\d) way 1", "LDN_CLS_CMD_TARGET_WAY1", "CLS_TARGET_WAY1"),
         ("CLS_CMD", r"(\d) stash", "LDN_CLS_CMD_TARGET_STASH", "CLS_TARGET_STASH"),
         ("CLS_CMD", r"(\d) default", "LDN_CLS_CMD_TARGET_DEFAULT", "CLS_TARGET_DEFAULT"),
         ("CLS_CMD", r"(\d) TCAM", "LDN_CLS_CMD_TARGET_TCAM", "CLS_TARGET_TCAM"),
         ("ID", r"``(0x[0-9A-F]+)``", "LDN_ID_VALUE", "ID_VALUE"),
         ("VERSION", r"``(0x[0-9A-F]+)``", "LDN_VERSION_VALUE", "VERSION_VALUE")]

errors = []


def fail(text):
    errors.append(text)
    print("mismatch: " + text)


def c_number(text):
    return re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]\b", r"\1", text)


# Read the register tables of the specification, one list of rows per window
def read_spec():
    text = SPEC.read_text()
    text = text[text.index("\nRegister map\n"):text.index("\nReset and initialization\n")]
    tables = {}
    title = None
    for section in re.split(r"\n(?=\S[^\n]*\n~+\n)", text):
        heading = section.split("\n", 1)[0].strip()
        if heading in WINDOWS:
            title = heading
        rows = re.split(r"\n   \* - ", section)[1:]
        if title is None or not rows or not rows[0].startswith("Offset"):
            continue
        tables[title] = []
        for row in rows[1:]:
            cells = [" ".join(cell.split()) for cell in re.split(r"\n     - ", row)]
            tables[title].append(cells)
    bases = dict(re.findall(r"``(0x[0-9A-F]+)``\n     - (\w+)", text))
    return tables, {name: int(base, 16) for base, name in bases.items()}


# Every address of a table row, by name and index
def row_addresses(offset_text, names):
    offsets = re.findall(r"``([^`]+)``", offset_text)
    labels = re.findall(r"``([^`]+)``", names)
    if len(offsets) == 2 and "-" in offset_text and len(labels) == 4:
        first = int(offsets[0], 16)
        return [(label + half, (), first + 8 * n + 4 * h)
                for n, label in enumerate(labels) for h, half in enumerate(("_LO", "_HI"))]
    if len(offsets) == 2 and "-" in offset_text:
        base, last = offsets
        label = re.sub(r"\[.*", "", labels[0])
        variables = sorted(set(re.findall(r"\b[tij]\b", base)))
        count = (int(re.sub(r"\s*\+.*", "", last), 16) - int(re.sub(r"\s*\+.*", "", base), 16)) // 4 + 1
        result = []
        for t in INDEX_RANGE["t"] if variables else [None]:
            for w in range(count):
                index = (t, w) if variables else (w,)
                result.append((label, index, eval(base, {"t": t}) + 4 * w))
        return result
    if len(offsets) == 1 and re.search(r"\b[tij]\b", offsets[0]):
        label = re.sub(r"\[.*", "", labels[0])
        variables = sorted(set(re.findall(r"\b[tij]\b", offsets[0])))
        if variables == ["t"]:
            return [(label, (t,), eval(offsets[0], {"t": t})) for t in INDEX_RANGE["t"]]
        return [(label, (i, j), eval(offsets[0], {"i": i, "j": j}))
                for i in INDEX_RANGE["i"] for j in INDEX_RANGE["j"]]
    return [(label, (), int(offset, 16)) for label, offset in zip(labels, offsets)]


def read_header():
    plain, calls = {}, {}
    for match in re.finditer(r"#define (\w+)(\(([^)]*)\))? (.+)", HEADER.read_text()):
        name, _, args, body = match.groups()
        body = c_number(body.split("/*")[0].strip())
        if args is not None:
            calls[name] = ([arg.strip() for arg in args.split(",")], body)
            continue
        try:
            plain[name] = eval(body, {})
        except Exception:
            fail(f"header {name}: cannot parse the value '{body}'")
    return plain, calls


# Every row of every table of the specification, as lists of cells
def read_spec_rows():
    rows = []
    for table in re.split(r"\n\.\. list-table::", SPEC.read_text())[1:]:
        table = re.split(r"\n(?=\S)", table, maxsplit=1)[0]
        for row in re.split(r"\n   \* - ", table)[1:]:
            rows.append([" ".join(cell.split()) for cell in re.split(r"\n     - ", row)])
    return rows


# Coded values of one field as the specification lists them ("0 way 0, 1 way 1, ...")
def enumeration(text):
    return [(int(value), words) for value, words in re.findall(
        r"(?:^|[(,]\s*|:\s+)(\d+) ([A-Za-z][A-Za-z0-9 ]*?)\s*(?=[,.;()]|$)", text)]


# Field descriptions of a register row, keyed by mask: name and text after the bit range
def row_fields(fields):
    result = {}
    parts = re.split(r"\[(\d+)(?::(\d+))?\]", fields)
    for index in range(1, len(parts), 3):
        high, low = int(parts[index]), int(parts[index + 1] or parts[index])
        text = parts[index + 2].strip()
        name = re.match(r"(?:``)?([a-z_]*)", text)[1]
        result[(1 << (high + 1)) - (1 << low)] = (name, text)
    return result


def normalized(words):
    return re.sub(r"[^A-Z0-9]", "", words.upper())


# An item is left out of the header when reserved or an alias of another item
def optional_item(words):
    return "reserved" in words or words.startswith("acts as")


def check_commands(plain, register_rows, rows):
    """Coded field values of the header against the specification, the command targets first."""
    checked = 0
    covered = {}
    placed = set()
    for key, value in sorted(plain.items()):
        if re.search(r"_(SHIFT|MASK)$", key):
            continue
        parts = key.split("_")
        field = next(("_".join(parts[:cut]) for cut in range(len(parts) - 1, 1, -1)
                      if "_".join(parts[:cut]) + "_MASK" in plain), None)
        if field is None:
            continue
        register = max((name for name in register_rows if field.startswith(name + "_")), key=len,
                       default=None)
        if register is None:
            fail(f"{key}: field {field} belongs to no register of the specification")
            continue
        placed.add(key)
        suffix = key[len(field) + 1:]
        mask = plain[field + "_MASK"]
        shift = plain.get(field + "_SHIFT", 0)
        checked += 1
        if (value << shift) & ~mask:
            fail(f"{key} = {value} does not fit its field {field}_MASK {mask:#x}")

        # Take the values from the register row, or from the table that describes the field
        name, text = row_fields(register_rows[register]).get(mask, (None, ""))
        items = enumeration(text)
        if not items and name:
            found = {tuple(enumeration(cells[-1])) for cells in rows
                     if cells[0] == f"``{name}``" and enumeration(cells[-1])}
            if len(found) == 1:
                items = list(found.pop())
            elif found:
                fail(f"{key}: the specification gives {len(found)} different value lists for {name}")
                continue
        if not items:
            fail(f"{key}: cannot find the values of field {field} ({name or 'unnamed'}) "
                 f"in the specification")
            continue
        matches = [(number, words) for number, words in items
                   if suffix in (normalized(words), normalized(words.split()[0]))]
        if len(matches) != 1:
            fail(f"{key}: {len(matches)} values of the specification named {suffix} in "
                 f"{[words for _, words in items]}")
            continue
        covered.setdefault(field, (items, set()))[1].add(matches[0])
        if matches[0][0] != value:
            fail(f"{key} is {value}, the specification gives {matches[0][0]} ({matches[0][1]})")

    # Every other value named after a command register must be one of its fields' values
    for key in sorted(plain):
        command = [name for name in register_rows if name.endswith("_CMD") and key.startswith(name + "_")]
        if command and key not in placed and not re.search(r"_(SHIFT|MASK)$", key):
            checked += 1
            fail(f"{key}: a value of {command[0]} that belongs to no field of the header")

    # Every value that the specification lists for a field that the header codes
    for field, (items, seen) in covered.items():
        for item in items:
            checked += 1
            if item not in seen and not optional_item(item[1]):
                fail(f"{field}: the specification's value {item[0]} ({item[1]}) has no header name")

    # Every coded field of a command register, and the meaning of one-bit commands
    for register, fields in register_rows.items():
        if not register.endswith("_CMD"):
            continue
        for mask, (name, text) in row_fields(fields).items():
            items = enumeration(text)
            if not items:
                continue
            header = [key[:-5] for key, value in plain.items()
                      if key.startswith(register + "_") and key.endswith("_MASK") and value == mask]
            checked += 1
            if len(header) != 1:
                fail(f"{register}: no single header field for mask {mask:#x} ({text[:40]})")
                continue
            if mask & (mask - 1):
                if header[0] not in covered:
                    fail(f"{header[0]}: the specification codes {items}, the header names none")
                continue
            word = header[0][len(register) + 1:].lower()
            meaning = {number: words.split() for number, words in items}
            checked += 1
            if sorted(meaning) != [0, 1] or word not in meaning[1] or word in meaning[0]:
                fail(f"{header[0]}: bit set means {word}, the specification gives {items}")
    return checked


def verilog_number(match):
    return str(int(match[2].replace("_", ""), {"h": 16, "d": 10, "b": 2}[match[1].lower()]))


def read_package():
    values = {}
    for name, body in re.findall(r"localparam\s+(?:logic\s*\[[^\]]*\]|int)\s+(\w+)\s*=\s*([^;]+);",
                                 PACKAGE.read_text()):
        body = re.sub(r"\d+'([hdbHDB])([0-9A-Fa-f_]+)", verilog_number, body)
        values[name] = eval(body, {}, values)
    return values


# Constant values and field positions of the register file in the RTL
def read_register_file():
    values = {}
    for path in REGISTER_FILE:
        for name, body in re.findall(r"localparam\s+(?:logic\s*\[[^\]]*\]|int unsigned)\s+(\w+)\s*=\s*"
                                     r"(\d+'[hdbHDB][0-9A-Fa-f_]+|\d+);", path.read_text()):
            values[name] = int(re.sub(r"\d+'([hdbHDB])([0-9A-Fa-f_]+)", verilog_number, body))
    return values


def header_address(plain, calls, prefix, label, index):
    for name in ("LDN_" + prefix + label, "LDN_" + label):
        if name in plain and not index:
            return name, plain[name]
        if name in calls and index:
            args, body = calls[name]
            return name, eval(body, {}, dict(zip(args, index)))
    return None, None


def package_address(values, label, index):
    if label.startswith("CTR_") and index and "REG_" + label not in values:
        offset = values.get("CTR_" + label[4:] + "_OFFSET")
        if offset is None:
            return None
        return values["REG_CTR_RESULT"] + values["CTR_RESULT_STRIDE"] * index[0] + offset
    pair = re.fullmatch(r"(\w+)_(LO|HI)", label)
    if pair and "REG_STAT_" + pair[1] in values:
        return values["REG_STAT_" + pair[1]] + (4 if pair[2] == "HI" else 0)
    base = values.get("REG_" + label)
    if base is None or not index:
        return base
    if label == "TIER_SEED":
        return base + values["TIER_SEED_STRIDE"] * index[0] + 4 * index[1]
    if label == "TEMPLATE":
        return base + values["TEMPLATE_STRIDE"] * index[0] + 4 * index[1]
    return base + 4 * index[-1]


def spec_ranges(name, fields):
    ranges = set()
    found = re.findall(r"\[(\d+)(?::(\d+))?\]", fields)
    found += re.findall(r"uses bits (\d+):(\d+)", fields)
    for high, low in found:
        high, low = int(high), int(low or high)
        if high >= 32:
            if not name.endswith("_HI"):
                continue
            high, low = high - 32, low - 32
        elif name.endswith("_HI"):
            continue
        ranges.add(((1 << (high + 1)) - (1 << low), low))
    return ranges


def main():
    tables, bases = read_spec()
    spec_rows = read_spec_rows()
    plain, calls = read_header()
    values = read_package()
    register_file = read_register_file()
    checked = 0
    print(f"read {sum(map(len, tables.values()))} register rows of {len(tables)} windows")

    # Compare window bases
    for title, (_, window, header_window) in WINDOWS.items():
        base = bases[title]
        for where, value in (("header", plain.get(f"LDN_{header_window}_BASE")),
                             ("package", values.get("WIN_" + window))):
            checked += 1
            if value != base:
                fail(f"{title} window base {where} {value}, specification {base:#x}")

    # Compare addresses and fields of every register
    spec_fields = {}
    spec_addresses = set()
    register_rows = {}
    for title, rows in tables.items():
        prefix = WINDOWS[title][0]
        window_base = bases[title]
        for cells in rows:
            offset_text, names, _, fields = cells[:4]
            for label, index, offset in row_addresses(offset_text, names):
                address = window_base + offset
                spec_addresses.add(address)
                name, header = header_address(plain, calls, prefix, label, index)
                package = package_address(values, label, index)
                checked += 2
                if header != address:
                    fail(f"{label}{list(index)} header {name} {header if header is None else hex(header)}, "
                         f"specification {address:#06x}")
                if package != address:
                    fail(f"{label}{list(index)} package {package if package is None else hex(package)}, "
                         f"specification {address:#06x}")
                if index and any(index):
                    continue
                if name and not index:
                    register_rows[name] = fields
                ranges = spec_ranges(label, fields if "Same bits" not in fields else
                                     spec_fields.get("IRQ_STATUS", ""))
                spec_fields[label] = fields
                masks = {key: value for key, value in plain.items() if re.fullmatch(
                    re.escape(FIELD_PREFIX.get(label, name or "-")) + r"_\w+_MASK", key)}
                if not ranges:
                    if masks:
                        print(f"note: {label} has no field positions in the specification, "
                              f"the header has {sorted(masks)}")
                    continue
                checked += 1
                if {mask for mask, _ in ranges} != set(masks.values()):
                    fail(f"{label} fields {sorted(hex(mask) for mask, _ in ranges)} in the "
                         f"specification, {sorted(hex(mask) for mask in masks.values())} in the header")
                for key, mask in masks.items():
                    shift = plain.get(key[:-5] + "_SHIFT")
                    checked += 1
                    if shift is not None and (mask >> shift) & 1 == 0 or shift and (mask >> (shift - 1)) & 1:
                        fail(f"{key[:-5]}_SHIFT {shift} is not the low bit of its mask {mask:#x}")

    # Find registers of the header and package that the specification does not have
    extra = [(key, value) for key, value in plain.items()
             if value >= 0x1000 and not re.search(r"_(MASK|BASE|VALUE)$", key)]
    extra += [(key, eval(body, {}, dict.fromkeys(args, 0))) for key, (args, body) in calls.items()]
    extra += [(key, value) for key, value in values.items() if key.startswith("REG_")]
    for key, value in extra:
        checked += 1
        if value not in spec_addresses:
            fail(f"{key} at {value:#06x} is no register of the specification")

    # Compare the package's field positions with the specification
    for key, value in values.items():
        match = re.fullmatch(r"(\w+?)_([A-Z0-9_]+)_(BIT|LSB)", key)
        if not match:
            continue
        owner = {"PROF1": "CLS_PROF1", "IRQ": "IRQ_STATUS", "CMD": "POL_CMD"}.get(match[1], match[1])
        owners = [label for label in spec_fields if key.startswith(label + "_")] or [owner]
        lows = {low for label in owners for _, low in spec_ranges(label, spec_fields.get(label, ""))}
        checked += 1
        if value not in lows:
            fail(f"package {key} = {value}, specification field lows {sorted(lows)} of {owners}")

    # Compare coded values
    for label, pattern, header_name, package_name in CODES:
        found = re.search(pattern, SPEC.read_text() if label is None else spec_fields.get(label, ""))
        if not found:
            fail(f"no '{pattern}' in the fields of {label}")
            continue
        wanted = int(found[1], 0)
        for where, value in (("header " + str(header_name), plain.get(header_name)),
                             ("package " + str(package_name), values.get(package_name)),
                             ("RTL " + str(package_name), register_file.get(package_name, "absent"))):
            if where.endswith("None") or value == "absent":
                continue
            checked += 1
            if value != wanted:
                fail(f"{label or 'code'} {where} is {value}, specification {wanted}")

    # Compare the coded values of the header, command targets among them
    commands = check_commands(plain, register_rows, spec_rows)
    checked += commands
    print(f"{commands} comparisons of coded field values")

    # Compare the configuration bits of the register file with the specification
    config_lows = {low for _, low in spec_ranges("CONFIG", spec_fields.get("CONFIG", ""))}
    for key, value in register_file.items():
        if re.fullmatch(r"CONFIG_\w+_(BIT|LSB)", key):
            checked += 1
            if value not in config_lows:
                fail(f"RTL {key} = {value}, specification CONFIG field lows {sorted(config_lows)}")

    print(f"{checked} comparisons, {len(errors)} mismatches")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
