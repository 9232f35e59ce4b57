#!/usr/bin/env python3
"""Check that every test or proof named in the design review tables exists and must pass, and that
every row names one that ci runs."""

import argparse
import os
import re
import sys

ROW_START = re.compile(r"^   \* - ")
CELL_START = re.compile(r"^     - ")
NAME = re.compile(r"``([a-z][a-z0-9_]*)``")


def suite_status(path):
    """name -> status of every line of a test list."""
    status = {}
    with open(path, encoding="utf-8") as suite:
        for line in suite:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if len(fields) < 3:
                raise ValueError(f"{path}: cannot read line: {line.rstrip()}")
            status[fields[0]] = fields[2]
    return status


def last_cells(path):
    """(row id, text of the last cell) of every row of every list table."""
    rows = []
    cells = None

    def close():
        if cells:
            rows.append((cells[0].split()[0] if cells[0].split() else "?", " ".join(cells[-1].split())))

    with open(path, encoding="utf-8") as review:
        for line in review:
            text = line.rstrip("\n")
            if ROW_START.match(text):
                close()
                cells = [text[len("   * - "):]]
            elif cells is not None and CELL_START.match(text):
                cells.append(text[len("     - "):])
            elif cells is not None and text.startswith("       "):
                cells[-1] += " " + text.strip()
            elif cells is not None and text.strip() and not text.startswith(" "):
                close()
                cells = None
    close()
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--review", required=True)
    parser.add_argument("--suite", required=True, help="tests of make test")
    parser.add_argument("--targets", required=True, help="tests of make targets")
    parser.add_argument("--formal", required=True, help="folder of the sby files of make formal")
    args = parser.parse_args()

    tests = suite_status(args.suite)
    targets = suite_status(args.targets)
    proofs = {os.path.splitext(name)[0] for name in os.listdir(args.formal) if name.endswith(".sby")}

    problems = []
    rows = [row for row in last_cells(args.review) if row[0] not in ("ID", "Case")]
    if not rows:
        problems.append(f"{args.review}: no table row found")
    for row_id, cell in rows:
        names = NAME.findall(cell)
        if not names:
            problems.append(f"row {row_id}: names no test or proof")
        in_ci = 0
        for name in names:
            if name in tests:
                in_ci += 1
                if tests[name] != "pass":
                    problems.append(f"row {row_id}: {name} has status {tests[name]} in {args.suite}")
            elif name in targets:
                if targets[name] != "pass":
                    problems.append(f"row {row_id}: {name} has status {targets[name]} in {args.targets}")
            elif name in proofs:
                in_ci += 1
            else:
                problems.append(f"row {row_id}: {name} is no test of {args.suite} or {args.targets} "
                                f"and no proof of {args.formal}")
        # a target-2 run is outside ci, so it cannot be a row's only cover
        if names and not in_ci:
            problems.append(f"row {row_id}: names no test of {args.suite} and no proof of {args.formal}")

    for problem in problems:
        print(f"design review: {problem}")
    if problems:
        print(f"design review check FAILED, {len(problems)} problems")
        return 1
    print(f"design review check: {len(rows)} rows, every named test or proof exists and must pass, each row names one that ci runs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
