#!/usr/bin/env python3
"""Compare mgb_regs.h with the register map tables of the interface document.

Every register of the document's register map must have its address in the
header, at every index of an indexed register, and every bit field that the
tables give ([hi:lo] or [n]) must have a header macro of the same position and
width. Every MGB_REG_ address and every profile field of the header must be in
the document. Exits with 1 on any mismatch, each printed on a line of its own.
"""

import argparse
import re
import sys

# Header macros of the fields that the document names in lower case, by
# register and bit range
FIELD_MACROS = {
    ("STAGE_CODE_INDEX", "23:0"): "MGB_STAGE_CODE_INDEX_MASK",
    ("STAGE_LFSR1_COUNT", "23:0"): "MGB_STAGE_LFSR_COUNT_MASK",
    ("STAGE_LFSR2_COUNT", "23:0"): "MGB_STAGE_LFSR_COUNT_MASK",
    ("STAGE_INT_COUNT", "7:0"): "MGB_STAGE_INT_COUNT_MASK",
    ("STAGE_PERIOD_INDEX", "15:0"): "MGB_STAGE_PERIOD_INDEX_MASK",
    ("COMMIT_BLOCK_HI", "22:0"): "MGB_BLOCK_HI_MASK",
    ("COMMIT", "5:0"): "MGB_COMMIT_CHANNEL_MASK",
    ("COMMIT_CANCEL", "5:0"): "MGB_COMMIT_CHANNEL_MASK",
    ("COMMIT_STATUS", "7:0"): "MGB_COMMIT_STATUS_USED_MASK",
    ("CMD_BLOCK_HI", "22:0"): "MGB_BLOCK_HI_MASK",
    ("CMD_ISSUE", "5:0"): "MGB_CMD_ISSUE_CHANNEL_MASK",
    ("LOOP_MODE", "5:0"): "MGB_LOOP_MODE_CHANNEL_MASK",
    ("BASE_LO", "31:6"): "MGB_RING_BASE_LO_MASK",
    ("BASE_HI", "7:0"): "MGB_RING_BASE_HI_MASK",
    ("SIZE", "16:0"): "MGB_RING_SIZE_MASK",
    ("READ_INDEX", "15:0"): "MGB_RING_INDEX_MASK",
    ("WRITE_INDEX", "15:0"): "MGB_RING_INDEX_MASK",
    ("LENGTH", "23:0"): "MGB_SIGNAL_LENGTH_MASK",
    ("LFSR1_LENGTH", "5:0"): "MGB_SIGNAL_LFSR_LENGTH_MASK",
    ("LFSR2_LENGTH", "5:0"): "MGB_SIGNAL_LFSR_LENGTH_MASK",
    ("LFSR1_RELOAD", "23:0"): "MGB_SIGNAL_LFSR_RELOAD_MASK",
    ("LFSR2_RELOAD", "23:0"): "MGB_SIGNAL_LFSR_RELOAD_MASK",
    ("CHAN_STATUS_c", "0"): "MGB_CHAN_STATUS_ENABLED",
    ("CHAN_STATUS_c", "1"): "MGB_CHAN_STATUS_ERROR",
    ("CHAN_STATUS_c", "2"): "MGB_CHAN_STATUS_COMMIT_PENDING",
    ("CHAN_STATUS_c", "3"): "MGB_CHAN_STATUS_COMMAND_PENDING",
    ("CHAN_STATUS_c", "4"): "MGB_CHAN_STATUS_HW_LOOP",
    ("CHAN_STATUS_c", "15:8"): "MGB_CHAN_STATUS_GENERATION",
    ("CAPTURE_BLOCK_HI", "22:0"): "MGB_BLOCK_HI_MASK",
    ("CAPTURE_CFG", "4:0"): "MGB_ACQ_CAPTURE_CFG_DECIMATION",
    ("CAPTURE_CFG", "10:8"): "MGB_ACQ_CAPTURE_CFG_REQUANT",
    ("ACQ_STATUS", "10:8"): "MGB_ACQ_STATUS_OUTCOME",
    ("ACQ_STATUS", "21:16"): "MGB_ACQ_STATUS_CODES_FINISHED",
    ("FIRST_BIN", "23:0"): "MGB_ACQ_FIRST_BIN_MASK",
    ("BIN_STEP", "23:0"): "MGB_ACQ_BIN_STEP_MASK",
    ("SEARCH_CFG", "6:0"): "MGB_ACQ_SEARCH_CFG_BINS",
    ("SEARCH_CFG", "13:8"): "MGB_ACQ_SEARCH_CFG_CODES",
    ("SEARCH_CFG", "29:24"): "MGB_ACQ_SEARCH_CFG_SEGMENTS",
    ("WINDOW_INDEX", "23:0"): "MGB_ACQ_WINDOW_INDEX_MASK",
    ("CODE_SELECT", "4:0"): "MGB_ACQ_CODE_SELECT_MASK",
    ("CODE_SIGNAL", "2:0"): "MGB_ACQ_CODE_SIGNAL_MASK",
    ("CODE_MEM_BASE", "8:0"): "MGB_ACQ_CODE_MEM_BASE_MASK",
    ("RESULT_SELECT", "4:0"): "MGB_ACQ_RESULT_SELECT_MASK",
    ("RESULT_INFO", "2:0"): "MGB_ACQ_RESULT_INFO_PEAKS",
    ("RESULT_INFO", "8"): "MGB_ACQ_RESULT_INFO_OVERFLOW",
    ("RESULT_INFO", "16"): "MGB_ACQ_RESULT_INFO_FINISHED",
    ("RESULT_PEAKp_CELL", "15:0"): "MGB_ACQ_PEAK_CELL_LAG",
    ("RESULT_PEAKp_CELL", "21:16"): "MGB_ACQ_PEAK_CELL_BIN",
}

# Fields that the document gives in words rather than in brackets
PROSE_FIELDS = {
    "BASE_LO": ["31:6"],
}

# Indexed registers: header macro, index names and their ranges (from the
# document's text around each table) and the document's address rule
INDEXED = {
    "STAGE_CFG0..7": ("MGB_REG_STAGE_CFG", [("k", 8)], lambda k: 0x0200 + 4 * k),
    "PROFILE_p_WORDk": ("MGB_REG_PROFILE", [("p", 8), ("k", 8)],
                        lambda p, k: 0x0A00 + 0x20 * p + 4 * k),
    "CHAN_STATUS_c": ("MGB_REG_CHAN_STATUS", [("c", 64)], lambda c: 0x0800 + 4 * c),
    "RESULT_PEAKp_VALUE": ("MGB_REG_ACQ_RESULT_PEAK_VALUE", [("p", 4)],
                           lambda p: 0x0B70 + 8 * p),
    "RESULT_PEAKp_CELL": ("MGB_REG_ACQ_RESULT_PEAK_CELL", [("p", 4)],
                          lambda p: 0x0B74 + 8 * p),
}

# Subsections of the register map, with the header's name rule for their
# registers and fields. Relative tables repeat at a base and stride.
SECTIONS = {
    "Global": {"reg": "MGB_REG_{}", "field": "MGB_{}"},
    "Timebase": {"reg": "MGB_REG_{}", "field": "MGB_{}"},
    "Channel staging and commit": {"reg": "MGB_REG_{}", "field": "MGB_{}"},
    "NCO commands": {"reg": "MGB_REG_{}", "field": "MGB_{}"},
    "Loop engine": {"reg": "MGB_REG_{}", "field": "MGB_{}"},
    "Rings": {"reg": "MGB_RING_{}", "field": "MGB_RING_{}", "base": 0x0300,
              "stride": 0x20, "count": 4, "macro": "MGB_REG_RING"},
    "Signal table": {"reg": "MGB_SIGNAL_{}", "field": "MGB_SIGNAL_{}", "base": 0x0400,
                     "stride": 0x20, "count": 8, "macro": "MGB_REG_SIGNAL"},
    "Channel status": {"reg": "MGB_REG_{}", "field": "MGB_{}"},
    "Acquisition engine": {"reg": "MGB_REG_ACQ_{}", "field": "MGB_ACQ_{}"},
}


def read_header(path):
    """Object-like and function-like macros of the header, evaluated."""
    text = open(path).read().replace("\\\n", " ")
    objects = {}
    functions = {}
    for line in text.splitlines():
        match = re.match(r"#define\s+(MGB_\w+)\(([^)]*)\)\s+(.*)$", line)
        if match:
            params = [p.strip() for p in match.group(2).split(",")]
            functions[match.group(1)] = (params, match.group(3).strip())
            continue
        match = re.match(r"#define\s+(MGB_\w+)\s+(.*)$", line)
        if match:
            objects[match.group(1)] = match.group(2).strip()
    values = {}

    def expression(body, bindings):
        body = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]?(ll|LL)?\b", r"\1", body)
        body = body.replace("/", "//")
        return eval(body, {"__builtins__": {}}, bindings)

    def value(name):
        if name not in values:
            body = objects[name]
            names = {n: value(n) for n in re.findall(r"\bMGB_\w+\b", body) if n in objects}
            values[name] = expression(body, names)
        return values[name]

    numbers = {}
    for name in objects:
        try:
            numbers[name] = value(name)
        except Exception:
            pass

    def call(name, *args):
        params, body = functions[name]
        bindings = dict(numbers)
        bindings.update(zip(params, args))
        return expression(body, bindings)

    return numbers, functions, call


def read_tables(path):
    """Rows of every simple table of the register map, by subsection."""
    lines = open(path).read().splitlines()
    start = lines.index("Register map")
    end = next(i for i in range(start + 2, len(lines) - 1)
               if re.match(r"^-{3,}$", lines[i + 1]))
    tables = []
    section = None
    i = start + 2
    while i < end:
        line = lines[i]
        if i + 1 < end and re.match(r"^~{3,}$", lines[i + 1]):
            section = line.strip()
            i += 2
            continue
        if re.match(r"^=+(\s+=+)+\s*$", line):
            spans = [m.span() for m in re.finditer(r"=+", line)]
            header = [lines[i + 1][a:(spans[k + 1][0] if k + 1 < len(spans) else None)].strip()
                      for k, (a, b) in enumerate(spans)]
            rows = []
            j = i + 3
            while not re.match(r"^=+(\s+=+)+\s*$", lines[j]):
                cells = [lines[j][a:(spans[k + 1][0] if k + 1 < len(spans) else None)].strip()
                         for k, (a, b) in enumerate(spans)]
                if cells[0] and (not rows or cells[1]):
                    rows.append(cells)
                else:
                    for k, cell in enumerate(cells):
                        if cell:
                            rows[-1][k] = (rows[-1][k] + " " + cell).strip()
                j += 1
            tables.append((section, header, rows))
            i = j + 1
            continue
        i += 1
    return tables


def bit_range(text):
    if ":" in text:
        hi, lo = (int(x) for x in text.split(":"))
    else:
        hi = lo = int(text)
    return hi, lo


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--header", required=True)
    parser.add_argument("--document", required=True)
    args = parser.parse_args()

    numbers, functions, call = read_header(args.header)
    tables = read_tables(args.document)
    errors = []
    checked = {"addresses": 0, "fields": 0}
    documented = set()

    def expect_field(prefix, hi, lo, where):
        width = hi - lo + 1
        mask = ((1 << width) - 1) << lo
        checked["fields"] += 1
        if prefix + "_SHIFT" in numbers and prefix + "_MASK" in numbers:
            shift = numbers[prefix + "_SHIFT"]
            got = numbers[prefix + "_MASK"]
            # Fields taken out of a larger word have their mask at bit 0
            if got == mask >> lo:
                got = got << shift
            if shift != lo or got != mask:
                errors.append(f"{where}: {prefix} is at shift {shift} mask 0x{got:X}, "
                              f"the document gives bits {hi}:{lo}")
            return
        if prefix in numbers:
            if numbers[prefix] != mask:
                errors.append(f"{where}: {prefix} is 0x{numbers[prefix]:X}, "
                              f"the document gives bits {hi}:{lo} (0x{mask:X})")
            return
        errors.append(f"{where}: no header macro {prefix} for bits {hi}:{lo}")

    for section, header, rows in tables:
        if header[:2] == ["Word", "Bits"]:
            for word, bits, field, _ in rows:
                hi, lo = bit_range(bits)
                name = "MGB_PROFILE_" + field.upper().replace(".", "_")
                documented.add(name)
                where = f"profile word {word} field {field}"
                checked["fields"] += 1
                if name + "_WORD" not in numbers:
                    errors.append(f"{where}: no header macro {name}_WORD")
                    continue
                if numbers[name + "_WORD"] != int(word):
                    errors.append(f"{where}: {name}_WORD is {numbers[name + '_WORD']}")
                checked["fields"] -= 1
                expect_field(name, hi, lo, where)
            continue
        if header[:2] != ["Offset", "Name"] or section not in SECTIONS:
            continue
        rule = SECTIONS[section]
        if "base" in rule:
            documented.add(rule["macro"] + "0")
        for offset, name, _, fields in rows:
            name = name.split()[0]
            where = f"{section} {name}"
            match = re.match(r"^[+]?(0x[0-9A-Fa-f]+)", offset)
            address = int(match.group(1), 16)
            if name in INDEXED:
                macro, indices, rule_address = INDEXED[name]
                if macro not in functions:
                    errors.append(f"{where}: no header macro {macro}")
                else:
                    ranges = [range(n) for _, n in indices]
                    points = [()]
                    for r in ranges:
                        points = [p + (x,) for p in points for x in r]
                    for point in points:
                        checked["addresses"] += 1
                        got = call(macro, *point)
                        if got != rule_address(*point):
                            errors.append(f"{where}: {macro}{point} is 0x{got:X}, "
                                          f"the document gives 0x{rule_address(*point):X}")
                documented.add(macro + "0")
                documented.add(macro.replace("PEAK_", "PEAK0_"))
                field_name = name
            else:
                macro = rule["reg"].format(name)
                if name.startswith("ACQ_") and section == "Acquisition engine":
                    macro = "MGB_REG_" + name
                documented.add(macro)
                checked["addresses"] += 1
                if macro not in numbers:
                    errors.append(f"{where}: no header macro {macro}")
                elif numbers[macro] != address:
                    errors.append(f"{where}: {macro} is 0x{numbers[macro]:X}, "
                                  f"the document gives 0x{address:X}")
                if "base" in rule:
                    for r in range(rule["count"]):
                        checked["addresses"] += 1
                        want = rule["base"] + rule["stride"] * r + address
                        got = call(rule["macro"], r, numbers.get(macro, 0))
                        if got != want:
                            errors.append(f"{where}: {rule['macro']}({r}, {macro}) is "
                                          f"0x{got:X}, the document gives 0x{want:X}")
                field_name = name
            register = macro[len("MGB_REG_"):] if macro.startswith("MGB_REG_") else \
                macro[len("MGB_"):]
            found = [(m.group(1), m.group(2)) for m in
                     re.finditer(r"\[(\d+(?::\d+)?)\]\s*([A-Za-z_][A-Za-z0-9_]*)?", fields)]
            found += [(bits, None) for bits in PROSE_FIELDS.get(name, [])]
            for bits, word in found:
                hi, lo = bit_range(bits)
                key = (field_name, bits)
                if key in FIELD_MACROS:
                    prefix = FIELD_MACROS[key]
                    if prefix.endswith("_MASK") and prefix not in numbers:
                        prefix = prefix[:-len("_MASK")]
                elif word and re.match(r"^[A-Z][A-Z0-9_]*$", word):
                    prefix = f"MGB_{register}_{word}"
                else:
                    errors.append(f"{where}: bits [{bits}] have no header macro rule")
                    continue
                expect_field(prefix, hi, lo, f"{where} [{bits}]")

    # Addresses and profile fields of the header that the document lacks
    for name in sorted(numbers):
        if re.match(r"^MGB_REG_\w+$", name) and name not in documented:
            if name in ("MGB_REG_STAGE_CFG_COUNT",):
                continue
            errors.append(f"header {name} is not in the document's register map")
        match = re.match(r"^(MGB_PROFILE_\w+)_WORD$", name)
        if match and match.group(1) not in documented:
            errors.append(f"header {match.group(1)} is not in the document's profile table")

    for error in errors:
        print("FAIL: " + error)
    print(f"interface check: {checked['addresses']} addresses and {checked['fields']} fields "
          f"of the register map, {len(errors)} mismatches")
    # The bench's own count line gives the verdict of make test, so no PASS here
    sys.exit(1 if errors or not checked["fields"] else 0)


if __name__ == "__main__":
    main()
