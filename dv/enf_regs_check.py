#!/usr/bin/env python3
"""Check include/enf_regs.h against the register tables of doc/interface.rst."""

import argparse
import re
import sys


def read_defines(path):
    values = {}
    text = open(path, encoding="utf-8").read()
    text = re.sub(r"\\\n", " ", text)
    for name, value in re.findall(r"^#define\s+(ENF_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$", text, re.M):
        values[name] = int(value, 0)
    return values


def read_tables(path):
    """Every list-table of the document as (title, header, rows), rows as lists of cells."""
    lines = open(path, encoding="utf-8").read().splitlines()
    tables = []
    title = ""
    index = 0
    while index < len(lines):
        line = lines[index]
        if index + 1 < len(lines) and re.fullmatch(r"[=\-~^]{3,}", lines[index + 1]) and line.strip():
            title = line.strip()
        if line.startswith(".. list-table::"):
            rows = []
            index += 1
            while index < len(lines) and (not lines[index].strip() or lines[index].startswith(" ")):
                cell_line = lines[index]
                if re.match(r"^   \* - ", cell_line):
                    rows.append([cell_line[7:].strip()])
                elif re.match(r"^     - ", cell_line) and rows:
                    rows[-1].append(cell_line[7:].strip())
                elif cell_line.startswith("       ") and rows:
                    rows[-1][-1] += " " + cell_line.strip()
                index += 1
            if rows:
                tables.append((title, rows[0], rows[1:]))
            continue
        index += 1
    return tables


def plain(cell):
    return cell.replace("``", "").strip()


def bit_fields(text):
    """Bit ranges named in a sentence, in order, as (high, low)."""
    fields = []
    for high, low in re.findall(r"\b[Bb]its? (\d+)(?::(\d+))?", text):
        fields.append((int(high), int(low) if low else int(high)))
    return fields


def mask_of(high, low):
    return ((1 << (high - low + 1)) - 1) << low


class Checker:
    def __init__(self, defines):
        self.defines = defines
        self.errors = []
        self.checked = 0

    def expect(self, name, value, where):
        self.checked += 1
        if name not in self.defines:
            self.errors.append(f"{name} is missing, the specification gives 0x{value:X} ({where})")
        elif self.defines[name] != value:
            self.errors.append(
                f"{name} is 0x{self.defines[name]:X}, the specification gives 0x{value:X} ({where})")

    def field(self, prefix, bits, where):
        high, low = bits
        self.expect(prefix + "_MASK", mask_of(high, low), where)
        if prefix + "_SHIFT" in self.defines:
            self.expect(prefix + "_SHIFT", low, where)


def find_table(tables, first_column, title=None):
    for table_title, header, rows in tables:
        if plain(header[0]) == first_column and (title is None or table_title == title):
            if title is not None or len(header) > 1:
                return header, rows
    raise SystemExit(f"regs check: no table with the column {first_column!r} under {title!r}")


def row_by(rows, column, value):
    for row in rows:
        if plain(row[column]) == value:
            return row
    return None


# fields named in the content of block registers, in the order the specification names them
BLOCK_FIELDS = {
    "ID": ["ENF_ID_NODE_COUNT", "ENF_ID_ENABLE_COMPARE", "ENF_ID_ENABLE_BIRA", "ENF_ID_ENABLE_AXIS",
           "ENF_ID_MARKER"],
    "CONTROL": ["ENF_CONTROL_LOCK_VALID", "ENF_CONTROL_LOCK_OWNER"],
    "RELEASE_TIME": ["ENF_RELEASE_TIME_VALUE"],
    "STALL_LIMIT": ["ENF_STALL_LIMIT_VALUE"],
    "OWNER": ["ENF_OWNER_OWNER"],
    "ERRORS0": ["ENF_ERRORS0_CRC", "ENF_ERRORS0_HEADER"],
    "ERRORS1": ["ENF_ERRORS1_OWNERSHIP", "ENF_ERRORS1_TRUNCATION"],
    "ERRORS2": ["ENF_ERRORS2_FRAMING"],
    "LAST_ERROR": ["ENF_LAST_ERROR_CODE"],
    "ERROR_CLEAR": ["ENF_ERROR_CLEAR"],
    "BIST_CAP": ["ENF_BIST_CAP_VALUE"],
    "COMMAND": ["ENF_COMMAND_CODE"],
    "COMMAND_ERRORS": ["ENF_COMMAND_ERRORS_UNDEFINED", "ENF_COMMAND_ERRORS_OVERFLOW"],
    "FUSE_PULSE": ["ENF_FUSE_PULSE_VALUE"],
    "FUSE_LOAD_CYCLES": ["ENF_FUSE_LOAD_CYCLES"],
    "ANALYZE0": ["ENF_ANALYZE0_NEED_REPAIR", "ENF_ANALYZE0_UNREPAIRABLE", "ENF_ANALYZE0_SKIPPED"],
    "ANALYZE1": ["ENF_ANALYZE1_BITS"],
    "ANALYZE2": ["ENF_ANALYZE2_WORDS", "ENF_ANALYZE2_FREE"],
    "NODE_PAGE": ["ENF_NODE_PAGE_VALUE"],
}

NODE_FIELDS = {
    "INFO": ["ENF_NODE_INFO_NODE_ID", "ENF_NODE_INFO_POWERED", "ENF_NODE_INFO_ENABLED",
             "ENF_NODE_INFO_AVAILABLE", "ENF_NODE_INFO_RESULTS_LOST"],
    "REPAIR_CLEAR": ["ENF_NODE_REPAIR_CLEAR_FUSED"],
    "CFG_COMMIT": ["ENF_NODE_CFG_COMMIT"],
    "ACTION": ["ENF_NODE_ACTION_CODE"],
    "STORE_REMOVE": ["ENF_NODE_STORE_REMOVE_SLOTS", "ENF_NODE_STORE_REMOVE_MEMORY"],
}

REPAIR_COMMANDS = {"repair analyze": "REPAIR_ANALYZE", "repair burn": "REPAIR_BURN",
                   "repair load src=fuse": "LOAD_FUSE", "repair load src=bira": "LOAD_BIRA",
                   "clear errors": "CLEAR_ERRORS", "none": "NONE"}
REPAIR_ACTIONS = {"none": "NONE", "soft repair": "SOFT_REPAIR", "clear BIRA state": "CLEAR_BIRA",
                  "clear results": "CLEAR_RESULTS"}
COMMAND_ERRORS = ["NONE", "SCAN_BUSY", "SESSION_BUSY", "ILLEGAL", "ACTION_BUSY", "NO_BIRA",
                  "ACTION_CODE", "STOPPED"]
REPAIR_PAIR = [("rows", ["ENF_REPAIR_SLOT0"]), ("rows", ["ENF_REPAIR_SLOT1"]),
               ("rows", ["ENF_REPAIR_ROWS_REPAIRABLE"]), ("columns", ["ENF_REPAIR_SLOT2"]),
               ("columns", ["ENF_REPAIR_SLOT3"]), ("columns", ["ENF_REPAIR_COLUMNS_UNREPAIRABLE"])]


def name_macro(text):
    return re.sub(r"[^A-Za-z0-9]+", "_", plain(text).split("(")[0].strip()).strip("_").upper()


def check(spec, header):
    tables = read_tables(spec)
    text = open(spec, encoding="utf-8").read()
    check = Checker(read_defines(header))

    # block register map
    _, rows = find_table(tables, "Offset")
    listed = set()
    for row in rows:
        offset, name, _, reset, content = (plain(cell) for cell in row[:5])
        where = f"block register {name}"
        listed.add(f"ENF_REG_{name}")
        check.expect(f"ENF_REG_{name}", int(offset, 16), where)
        if reset != "build":
            check.expect(f"ENF_{name}_RESET", int(reset, 16), where)
        fields = bit_fields(content)
        names = BLOCK_FIELDS.get(name, [])
        if names and len(fields) < len(names):
            check.errors.append(f"{where}: the content names {len(fields)} fields, expected {len(names)}")
        for macro, bits in zip(names, fields):
            check.field(macro, bits, where)
    marker = re.search(r"(0x[0-9A-F]+) in bits 31:16", row_by(rows, 1, "ID")[4])
    check.expect("ENF_ID_MARKER_VALUE", int(marker.group(1), 16), "block register ID")
    for name in check.defines:
        if name.startswith("ENF_REG_") and name not in listed:
            check.errors.append(f"{name} is not in the block register map")

    # owner codes
    owners = re.search(r"coded as 0 none, 1 test port, 2 TAP bridge and\s+3 AXI4-Stream", text)
    if owners is None:
        check.errors.append("the owner coding sentence of section Ownership was not found")
    else:
        for code, macro in enumerate(["NONE", "TEST_PORT", "TAP", "AXIS"]):
            check.expect(f"ENF_OWNER_{macro}", code, "section Ownership")

    # status words of the fuse side and the scheduler
    for first, title, prefix, rename in [
            ("Bits", "APB registers", "ENF_FUSE_STATUS_", {"QUEUE_LEVEL": "QUEUE"}),
            ("Bits", "APB registers", "ENF_BIST_STATUS_", {"LANES_IN_USE": "LANES"})]:
        done = False
        for table_title, table_header, table_rows in tables:
            if plain(table_header[0]) != first or table_title != "Block register map":
                continue
            kind = plain(table_header[1])
            if ("Fuse" in kind) != (prefix == "ENF_FUSE_STATUS_"):
                continue
            for row in table_rows:
                bits = bit_fields("bits " + plain(row[0]))[0]
                macro = name_macro(row[1])
                check.field(prefix + rename.get(macro, macro), bits, kind)
            done = True
        if not done:
            check.errors.append(f"no status table for {prefix}")

    # interrupts
    for table_title, table_header, table_rows in tables:
        if plain(table_header[0]) != "Bit" or table_title != "Interrupts":
            continue
        prefix = "ENF_IRQ_" if plain(table_header[1]) == "Block interrupt" else "ENF_NODE_IRQ_"
        for row in table_rows:
            check.expect(prefix + name_macro(row[1]) + "_MASK", 1 << int(plain(row[0])),
                         plain(table_header[1]))
        if prefix == "ENF_IRQ_":
            check.expect("ENF_IRQ_ALL_MASK", (1 << len(table_rows)) - 1, "block interrupts")

    # node registers
    _, rows = find_table(tables, "Address")
    for row in rows:
        address, name, _, _, content = (plain(cell) for cell in row[:5])
        where = f"node register {name}"
        first = int(address.split()[0], 16)
        if " to " in name:
            low, high = name.split(" to ")
            stem = re.match(r"([A-Z_]+?)(\d+)$", low)
            for number in range(int(stem.group(2)), int(high[len(stem.group(1)):]) + 1):
                check.expect(f"ENF_NODE_REG_{stem.group(1)}{number}", first + number, where)
        elif name in ("PAGE", "REPAIR"):
            check.expect(f"ENF_NODE_REG_{name}_BASE", first, where)
        else:
            check.expect(f"ENF_NODE_REG_{name}", first, where)
        reset = re.search(r"Reset (0x[0-9A-F]+|\d+)", content)
        if reset:
            stem = "CFG_STAGE" if name.startswith("CFG_STAGE") else name
            check.expect(f"ENF_NODE_{stem}_RESET", int(reset.group(1), 0), where)
        for macro, bits in zip(NODE_FIELDS.get(name, []), bit_fields(content)):
            check.field(macro, bits, where)

    # node window decode
    window = re.search(r"node register\s+``apb_paddr\[(\d+):(\d+)\]`` of node ``apb_paddr\[(\d+):(\d+)\]``",
                       text)
    if window is None:
        check.errors.append("the node window sentence of section APB registers was not found")
    else:
        check.expect("ENF_NODE_WINDOW_BASE", 1 << (int(window.group(3)) + 1), "node window")
        check.expect("ENF_NODE_WINDOW_STRIDE", 1 << int(window.group(4)), "node window")
        if int(window.group(2)) != 2:
            check.errors.append("the node window does not address words")

    # node status word and the unavailable word
    _, rows = find_table(tables, "Bits", "Node status word")
    for row in rows:
        macro = name_macro(row[1])
        if macro == "RESERVED":
            continue
        check.field("ENF_STATUS_" + macro, bit_fields("bits " + plain(row[0]))[0], "node status word")
        if macro == "MARKER":
            check.expect("ENF_STATUS_MARKER", int(plain(row[2]).rstrip("."), 16), "node status word")
    unavailable = re.search(r"and (0x[0-9A-F]+) in bits 31:24", text)
    check.expect("ENF_STATUS_UNAVAILABLE_MARKER", int(unavailable.group(1), 16), "unavailable word")

    # page 4 word 1
    state = re.search(r"last command error code in bits (\d+):(\d+),\s+command error count"
                      r" \(saturating at 255\) in bits (\d+):(\d+)", text)
    check.field("ENF_NODE_CMD_ERR", (int(state.group(1)), int(state.group(2))), "page 4 word 1")
    check.field("ENF_NODE_CMD_ERR_COUNT", (int(state.group(3)), int(state.group(4))), "page 4 word 1")

    # repair word pair
    pair_rows = [row for _, table_header, rows in tables if plain(table_header[0]) == "Word"
                 for row in rows if plain(row[0]) in ("rows", "columns")]
    if len(pair_rows) != len(REPAIR_PAIR):
        check.errors.append(f"the repair word pair table has {len(pair_rows)} rows")
    for row, (word, names) in zip(pair_rows, REPAIR_PAIR):
        ranges = [bit_fields("bits " + part.strip())[0] for part in plain(row[1]).split(",")]
        if plain(row[0]) != word:
            check.errors.append(f"repair word pair row {plain(row[1])} is in word {plain(row[0])}")
        if len(ranges) == 3:
            check.field(names[0] + "_ADDR", ranges[0], "repair word pair")
            check.expect(names[0] + "_ENABLE_MASK", mask_of(*ranges[1]), "repair word pair")
            check.expect(names[0] + "_FUSED_MASK", mask_of(*ranges[2]), "repair word pair")
        else:
            check.expect(names[0] + "_MASK", mask_of(*ranges[0]), "repair word pair")

    # codes
    _, rows = find_table(tables, "Code", "Ingress errors")
    for row in rows:
        check.expect("ENF_ERR_" + plain(row[1]), int(plain(row[0])), "ingress errors")
    for table_title, table_header, table_rows in tables:
        kind = plain(table_header[1]) if len(table_header) > 1 else ""
        for row in table_rows:
            if not plain(row[0]).isdigit():
                continue
            code = int(plain(row[0]))
            if kind == "Command":
                check.expect("ENF_CMD_" + REPAIR_COMMANDS[plain(row[1])], code, "repair commands")
            elif kind == "Action":
                check.expect("ENF_ACTION_" + REPAIR_ACTIONS[plain(row[1])], code, "REPAIR actions")
            elif kind == "Command error":
                check.expect("ENF_CMD_ERR_" + COMMAND_ERRORS[code], code, "node command errors")
    return check


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--spec", default="doc/interface.rst")
    parser.add_argument("--header", default="include/enf_regs.h")
    arguments = parser.parse_args()
    result = check(arguments.spec, arguments.header)
    for error in result.errors:
        print(f"regs check: {error}")
    if result.errors or result.checked < 200:
        print(f"regs check FAILED, {len(result.errors)} mismatches in {result.checked} values")
        return 1
    print(f"regs check: {result.checked} values of {arguments.header} match the specification")
    return 0


if __name__ == "__main__":
    sys.exit(main())
