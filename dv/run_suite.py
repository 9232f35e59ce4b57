#!/usr/bin/env python3
"""Run the simulation test suite and print one closing line of counts."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time
import zlib

STATUSES = ("pass", "known")
# rows of the durations file that give the build time of an image
BUILD_PREFIX = "build:"
FAIL_PATTERNS = (
    re.compile(r"TEST FAILED"),
    re.compile(r"%Error"),
    re.compile(r"%Fatal"),
    re.compile(r"Assertion failed", re.IGNORECASE),
)


def parse_suite(path):
    tests = []
    problems = []
    names = set()
    with open(path, encoding="utf-8") as suite:
        for number, line in enumerate(suite, 1):
            fields = line.split("#", 1)[0].split()
            if not fields:
                continue
            if len(fields) < 3 or fields[2] not in STATUSES:
                problems.append(f"{path}:{number}: expected '<name> <image> pass|known [plusargs]'")
                continue
            name, image, status = fields[:3]
            if name in names:
                problems.append(f"{path}:{number}: test {name} listed twice")
                continue
            names.add(name)
            tests.append({"name": name, "image": image, "status": status, "plusargs": fields[3:]})
    return tests, problems


def read_durations(path):
    durations = {}
    if os.path.isfile(path):
        with open(path, encoding="utf-8") as saved:
            for line in saved:
                fields = line.split("\t")
                if len(fields) == 2:
                    try:
                        durations[fields[0]] = float(fields[1])
                    except ValueError:
                        pass
    return durations


def run_order(tests, durations, with_builds=False):
    """Longest tests first, by measured or listed durations or, for a new test, by image.

    make builds the images in the order of their tests, so with_builds adds the build time of each
    image to its longest test, the longest chain of build and test. Added to every test of the
    image, it would put the short tests of a top image ahead of the long unit tests.
    """

    def seconds(test):
        if test["name"] in durations:
            return durations[test["name"]]
        if test["image"] == "top_default":
            return 1000.0
        if test["image"].startswith("top_"):
            return 100.0
        return 10.0

    weights = {test["name"]: seconds(test) for test in tests}
    if with_builds:
        longest = {}
        for test in tests:
            if weights[test["name"]] > weights.get(longest.get(test["image"]), -1.0):
                longest[test["image"]] = test["name"]
        for image, name in longest.items():
            weights[name] += durations.get(BUILD_PREFIX + image, 0.0)
    return sorted(tests, key=lambda test: weights[test["name"]], reverse=True)


def seed_of(name):
    # fixed per test name, and never zero, which would make Verilator pick a random seed
    return zlib.crc32(name.encode()) % 2147483646 + 1


def run_test(test, images, logs, timeout, extra_plusargs):
    binary = os.path.join(images, test["image"], "sim")
    log_path = os.path.join(logs, test["name"] + ".log")
    if not os.access(binary, os.X_OK):
        return "fail", f"image {test['image']} missing (build error?)", 0.0, None
    plusargs = list(test["plusargs"]) + extra_plusargs
    if not any(arg.startswith("+verilator+seed+") for arg in plusargs):
        plusargs.append(f"+verilator+seed+{seed_of(test['name'])}")
    command = [binary, "+verilator+rand+reset+2"] + plusargs
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        try:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout,
                                    stdin=subprocess.DEVNULL, check=False)
        except subprocess.TimeoutExpired:
            return "timeout", f"no end after {timeout} s", time.monotonic() - start, log_path
    elapsed = time.monotonic() - start
    with open(log_path, encoding="utf-8", errors="replace") as log:
        output = log.read()
    if result.returncode < 0:
        return "fail", f"killed by signal {-result.returncode}", elapsed, log_path
    if result.returncode != 0:
        return "fail", f"exit code {result.returncode}", elapsed, log_path
    for pattern in FAIL_PATTERNS:
        match = pattern.search(output)
        if match:
            line = output[match.start():].splitlines()[0].strip()
            return "fail", line[:160], elapsed, log_path
    if "TEST PASSED" not in output:
        return "fail", "no TEST PASSED line", elapsed, log_path
    return "pass", "", elapsed, log_path


def read_results(folder, tests):
    """Outcomes that make's test jobs wrote, one file a test."""
    outcomes = {}
    for test in tests:
        path = os.path.join(folder, test["name"] + ".tsv")
        if not os.path.isfile(path):
            continue
        with open(path, encoding="utf-8") as saved:
            for line in saved:
                fields = line.rstrip("\n").split("\t")
                if len(fields) == 5 and fields[0] == test["name"]:
                    try:
                        outcomes[test["name"]] = (fields[2], fields[3], float(fields[4]))
                    except ValueError:
                        pass
    return outcomes


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--suite", default="dv/tests/suite.txt")
    parser.add_argument("--images", default="build/sim")
    parser.add_argument("--logs", default="build/tests")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=float, default=600.0)
    parser.add_argument("--only", action="append", default=[], help="run only this test")
    parser.add_argument("--results", help="write name, status, outcome, reason and run time of each "
                        "test here")
    parser.add_argument("--estimates", help="test names and run times in seconds, tab-separated, "
                        "for the run order of tests not yet run in this log folder, and image build "
                        "times in rows named " + BUILD_PREFIX + "<image>")
    parser.add_argument("--estimate-prefix", default="",
                        help="take the estimate rows that begin with this prefix, where there are "
                        "any, before the rows without it (coverage: for the images built with "
                        "coverage)")
    parser.add_argument("--plusargs", action="append", default=[],
                        help="plusargs added after those of every test, separated by spaces")
    parser.add_argument("--plan", action="store_true",
                        help="print name:image of every test, longest chain of image build and test "
                        "first, and run nothing")
    parser.add_argument("--job", action="store_true",
                        help="run as a job of make: print the line of each test and write --results, "
                        "but no closing lines and no durations")
    parser.add_argument("--summary", metavar="FOLDER",
                        help="run nothing, and print the closing lines from the <test>.tsv files that "
                        "jobs wrote into this folder")
    args = parser.parse_args()

    if not os.path.isfile(args.suite):
        print(f"FAIL  suite {args.suite} not found")
        print("0 passed, 1 failed")
        return 1
    tests, problems = parse_suite(args.suite)
    durations_path = os.path.join(args.logs, "durations.tsv")
    # the log folder keeps only measured times, so a refreshed estimate is not shadowed
    measured = read_durations(durations_path)
    durations = read_durations(args.estimates) if args.estimates else {}
    if args.estimate_prefix:
        durations.update({name[len(args.estimate_prefix):]: seconds
                          for name, seconds in list(durations.items())
                          if name.startswith(args.estimate_prefix)})
    durations.update(measured)
    if args.plan:
        print(" ".join(f"{test['name']}:{test['image']}"
                       for test in run_order(tests, durations, with_builds=True)))
        return 0

    if not args.job:
        for problem in problems:
            print(f"FAIL  {problem}")
    else:
        problems = []
    if args.only:
        unknown = sorted(set(args.only) - {test["name"] for test in tests})
        for name in unknown:
            problems.append(name)
            print(f"FAIL  {name}: not in {args.suite}")
        tests = [test for test in tests if test["name"] in args.only]
    os.makedirs(args.logs, exist_ok=True)
    extra_plusargs = [arg for group in args.plusargs for arg in group.split()]

    outcomes = {}
    if args.summary:
        for name, (outcome, reason, elapsed) in read_results(args.summary, tests).items():
            outcomes[name] = (outcome, reason, elapsed)
            measured[name] = elapsed
        for test in tests:
            if test["name"] not in outcomes:
                outcomes[test["name"]] = ("fail", "not run", 0.0)
                label = "KNOWN" if test["status"] == "known" else "FAIL"
                print(f"{label:5} {test['name']}  not run, image {test['image']} or the test cores "
                      "did not build", flush=True)
    else:
        # the pool takes tests in submission order, so the longest start first
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            futures = {pool.submit(run_test, test, args.images, args.logs, args.timeout,
                                   extra_plusargs): test
                       for test in run_order(tests, durations)}
            for future in concurrent.futures.as_completed(futures):
                test = futures[future]
                outcome, reason, elapsed, log_path = future.result()
                outcomes[test["name"]] = (outcome, reason, elapsed)
                measured[test["name"]] = elapsed
                label = "PASS" if outcome == "pass" else "FAIL"
                if test["status"] == "known":
                    label = "KNOWN"
                detail = f"  {reason}" if reason else ""
                where = f"  ({log_path})" if log_path and outcome != "pass" else ""
                print(f"{label:5} {test['name']}  {elapsed:.1f} s{detail}{where}", flush=True)

    if args.results:
        with open(args.results, "w", encoding="utf-8") as results:
            for test in tests:
                outcome, reason, elapsed = outcomes[test["name"]]
                reason = " ".join(reason.split())
                results.write(f"{test['name']}\t{test['status']}\t{outcome}\t{reason}\t"
                              f"{elapsed:.1f}\n")
    if args.job:
        return 0

    passed = sum(1 for test in tests
                 if test["status"] == "pass" and outcomes[test["name"]][0] == "pass")
    failed = sum(1 for test in tests
                 if test["status"] == "pass" and outcomes[test["name"]][0] != "pass")
    failed += len(problems)
    known = [test for test in tests if test["status"] == "known"]

    with open(durations_path, "w", encoding="utf-8") as saved:
        for name, elapsed in sorted(measured.items()):
            saved.write(f"{name}\t{elapsed:.1f}\n")

    if known:
        listed = ", ".join(
            f"{test['name']} ({'passed' if outcomes[test['name']][0] == 'pass' else 'failed'})"
            for test in known)
        print(f"known issues, not counted: {listed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
