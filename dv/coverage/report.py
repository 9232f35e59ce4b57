#!/usr/bin/env python3
"""Merge the coverage files of a suite run and check the line, branch and cover-property figures."""

import argparse
import os
import re
import subprocess
import sys

HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
# the shipped rtl, without checkers and macro models
RTL_FILE = re.compile(r"^rtl/[^/]+\.sv$")
COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*$")
COVER_START = re.compile(r"^\s*cover\s+property\b")
# a row of the cover property table: checker, then label
PLAN_ROW = re.compile(r"^\s*\* - ``(enf_\w+_checker)``\n\s*- ``(c_\w+)``", re.MULTILINE)
EXCLUSION = re.compile(r"^(\S+)\s+(\d+)(?:-(\d+))?\s+(\S.*)$")
# a cover property that no test hits yet, listed as a known issue
KNOWN_UNHIT = re.compile(r"^cover\s+(enf_\w+_checker\.c_\w+)\s+(\S.*)$")


def read_points(path, problems):
    """Fields and count of every point of one coverage file, or None when it cannot be read."""
    points = []
    try:
        with open(path, encoding="utf-8", errors="strict") as data:
            lines = data.read().splitlines()
    except (OSError, UnicodeDecodeError) as error:
        problems.append(f"{path}: cannot be read ({error})")
        return None
    if not lines or lines[0] != HEADER:
        problems.append(f"{path}: no '{HEADER}' line at the top")
        return None
    for number, line in enumerate(lines[1:], 2):
        match = POINT.match(line)
        if not match:
            problems.append(f"{path}:{number}: not a coverage point")
            return None
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, separator, value = item.partition("\x02")
            if not separator:
                problems.append(f"{path}:{number}: field without a value")
                return None
            fields[key] = value
        if not {"f", "l", "t"} <= fields.keys():
            problems.append(f"{path}:{number}: point without file, line or type")
            return None
        points.append((fields, int(match.group(2))))
    if not points:
        problems.append(f"{path}: holds no coverage point")
        return None
    return points


def span_lines(fields, problems):
    """Source lines that a line point stands for, from its S field or else its own line."""
    span = fields.get("S", fields["l"])
    lines = set()
    for part in span.split(","):
        first, _, last = part.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            problems.append(f"point at {fields['f']}:{fields['l']} has an unreadable span '{span}'")
            return set()
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path, problems, known_unhit):
    exclusions = []
    with open(path, encoding="utf-8") as listing:
        for number, line in enumerate(listing, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            match = KNOWN_UNHIT.match(text)
            if match:
                known_unhit[match.group(1)] = f"{path}:{number}"
                continue
            match = EXCLUSION.match(text)
            if not match:
                problems.append(f"{path}:{number}: expected '<file> <line>[-<line>] <reason>'")
                continue
            first = int(match.group(2))
            last = int(match.group(3) or first)
            exclusions.append({"file": match.group(1), "lines": set(range(first, last + 1)),
                               "where": f"{path}:{number}", "used": False})
    return exclusions


def declared_covers(folder):
    """checker.label of every labelled cover property in the checker sources."""
    covers = set()
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv"):
            continue
        with open(os.path.join(folder, name), encoding="utf-8") as source:
            lines = source.read().splitlines()
        for index, line in enumerate(lines):
            if COVER_START.match(line) and index > 0:
                label = COVER_LABEL.match(lines[index - 1])
                covers.add(f"{name[:-3]}.{label.group(1) if label else '(unlabelled)'}")
    return covers


def ranges(numbers):
    numbers = sorted(numbers)
    parts = []
    start = previous = numbers[0]
    for number in numbers[1:] + [None]:
        if number is not None and number == previous + 1:
            previous = number
            continue
        parts.append(str(start) if start == previous else f"{start}-{previous}")
        if number is not None:
            start = previous = number
    return ", ".join(parts)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--suite", required=True)
    parser.add_argument("--data", required=True, help="folder of the <test>.dat files")
    parser.add_argument("--output", required=True, help="folder for the merged file and the lists")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--checkers", required=True, help="folder of the checker sources")
    parser.add_argument("--plan", required=True, help="verification plan that names every cover property")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    args = parser.parse_args()
    problems = []

    # one file for every test of the suite
    tests = []
    with open(args.suite, encoding="utf-8") as suite:
        for line in suite:
            fields = line.split("#", 1)[0].split()
            if fields:
                tests.append((fields[0], fields[2] if len(fields) > 2 else ""))
    files = []
    keys = set()
    notes = []
    for test, status in tests:
        path = os.path.join(args.data, test + ".dat")
        if not os.path.isfile(path):
            # a failing simulation stops before it writes its counters
            if status == "known":
                notes.append(f"{test} is a known failure and wrote no coverage, not counted")
            else:
                problems.append(f"{path}: missing, test {test} wrote no coverage")
            continue
        points = read_points(path, problems)
        if points is not None:
            files.append(path)
            keys.update(tuple(sorted(fields.items())) for fields, _ in points)
    if not tests:
        problems.append(f"{args.suite}: no test listed")

    # merge
    os.makedirs(args.output, exist_ok=True)
    merged_path = os.path.join(args.output, "merged.dat")
    merged = []
    if files:
        result = subprocess.run([args.verilator_coverage, "--write", merged_path] + files,
                                capture_output=True, text=True, check=False)
        if result.returncode != 0:
            problems.append(f"{args.verilator_coverage} failed: {result.stderr.strip()[:300]}")
        else:
            merged = read_points(merged_path, problems) or []
            if {tuple(sorted(fields.items())) for fields, _ in merged} != keys:
                problems.append(f"{merged_path}: its points differ from those of the test files")

    # lines and branches of the shipped rtl, merged over instances and builds. verilator gives an if
    # with an else as two line points and an if without one as two branch points, and every point
    # but a block is a branch.
    counts = {}
    for fields, count in merged:
        if fields["t"] not in ("line", "branch") or not RTL_FILE.match(fields["f"]):
            continue
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""),
               fields.get("S", ""))
        counts[key] = counts.get(key, 0) + count
    if merged and not counts:
        problems.append(f"{merged_path}: no line point of the rtl")
    known_unhit = {}
    exclusions = read_exclusions(args.exclusions, problems, known_unhit)

    def excluded(path, lines):
        found = [entry for entry in exclusions if entry["file"] == path and lines <= entry["lines"]]
        for entry in found:
            entry["used"] = True
        return bool(found)

    line_hits = {}
    branches = {}
    for key, count in counts.items():
        path, line, _, kind, _ = key
        lines = span_lines({"f": path, "l": str(line), "S": key[4]} if key[4] else
                           {"f": path, "l": str(line)}, problems)
        for number in lines:
            line_hits[(path, number)] = line_hits.get((path, number), 0) + count
        if kind != "block":
            branches[key] = (count, lines)

    line_total = line_hit = 0
    uncovered_lines = {}
    for (path, number), count in sorted(line_hits.items()):
        if excluded(path, {number}):
            if count:
                problems.append(f"{path}:{number} is excluded but covered")
            continue
        line_total += 1
        if count:
            line_hit += 1
        else:
            uncovered_lines.setdefault(path, []).append(number)
    branch_total = branch_hit = 0
    uncovered_branches = {}
    for key, (count, lines) in sorted(branches.items()):
        path, line, _, kind, _ = key
        if excluded(path, lines):
            if count:
                problems.append(f"{path}:{line} {kind} branch is excluded but covered")
            continue
        branch_total += 1
        if count:
            branch_hit += 1
        else:
            uncovered_branches.setdefault(path, []).append(f"{line} {kind}")
    for entry in exclusions:
        if not entry["used"]:
            problems.append(f"{entry['where']}: exclusion matches no coverage point")

    # cover properties, hit when any instance in any build is
    declared = declared_covers(args.checkers)
    hits = {}
    for fields, count in merged:
        if fields["t"] != "user":
            continue
        name = f"{os.path.splitext(os.path.basename(fields['f']))[0]}.{fields.get('o', '')}"
        hits[name] = hits.get(name, 0) + count
    for name in sorted(set(hits) - declared):
        problems.append(f"cover point {name} in the data but not found in {args.checkers}")
    for name in sorted(name for name in declared if name.endswith(".(unlabelled)")):
        problems.append(f"{name}: a cover property without a label")
    with open(args.plan, encoding="utf-8") as plan:
        planned = {f"{checker}.{label}" for checker, label in PLAN_ROW.findall(plan.read())}
    for name in sorted(declared - planned):
        problems.append(f"cover point {name} not named in the table of {args.plan}")
    for name in sorted(planned - declared):
        problems.append(f"cover point {name} named in {args.plan} but not found in {args.checkers}")
    covers = sorted(declared | set(hits))
    for name, where in sorted(known_unhit.items()):
        if name not in covers:
            problems.append(f"{where}: {name} is listed as not hit but is no cover property")
        elif hits.get(name):
            problems.append(f"{where}: {name} is listed as not hit but is hit")
    unhit = [name for name in covers if not hits.get(name) and name not in known_unhit]
    known = [name for name in covers if not hits.get(name) and name in known_unhit]

    # lists and figures
    report = []
    for path in sorted(set(uncovered_lines) | set(uncovered_branches)):
        if path in uncovered_lines:
            report.append(f"{path}: lines {ranges(uncovered_lines[path])}")
        if path in uncovered_branches:
            report.append(f"{path}: branches {', '.join(uncovered_branches[path])}")
    for name in unhit:
        report.append(f"cover point {name}: not hit")
    for name in known:
        report.append(f"cover point {name}: not hit, a listed known issue")
    with open(os.path.join(args.output, "uncovered.txt"), "w", encoding="utf-8") as listing:
        listing.write("".join(line + "\n" for line in report))
    with open(os.path.join(args.output, "covers.txt"), "w", encoding="utf-8") as listing:
        listing.write("".join(f"{name}\t{hits.get(name, 0)}\n" for name in covers))
    for line in report:
        print(line)

    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    for note in notes:
        print(f"coverage: {note}")
    print(f"coverage: {len(files)} of {len(tests)} test files merged")
    print(f"coverage: lines {line_percent:.2f}% ({line_hit} of {line_total}), "
          f"branches {branch_percent:.2f}% ({branch_hit} of {branch_total}), "
          f"cover points {len(covers) - len(unhit) - len(known)} of {len(covers)} hit "
          f"({len(known)} listed as not hit), "
          f"{sum(len(entry['lines']) for entry in exclusions)} lines excluded")
    if line_total == 0 or line_percent < args.minimum:
        problems.append(f"line coverage below {args.minimum:g}%")
    if branch_total == 0 or branch_percent < args.minimum:
        problems.append(f"branch coverage below {args.minimum:g}%")
    if unhit:
        problems.append(f"{len(unhit)} cover points not hit")
    for problem in problems:
        print(f"coverage: {problem} FAILED")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
