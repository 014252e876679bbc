#!/usr/bin/env python3
"""Excuse a failing test only when its log shows exactly the failure lines listed for it."""
import argparse
import collections
import re
import sys

# what a testbench or the simulator prints for a failure
FAILING = re.compile(r"^\s*ERROR\b|%(Error|Fatal|Warning)|TEST FAILED|Assertion failed")

# the test's own verdict, and what Verilator prints after any $fatal
VERDICT = re.compile(r"^(\[\d+\] )?%Fatal: \S+:\d+: Assertion failed in \S+: TEST FAILED\b")
STOP = re.compile(r"^%Error: \S+:\d+: Verilog \$stop$")
ABORT = "Aborting..."
ERROR_COUNT = re.compile(r"TEST FAILED\b.*?\b(\d+) errors?\b")

# exit status of timeout when it stops a run
TIME_OUT = 124


def normal(line):
    """A log line as the lists give it, without Verilator's time stamp and source location and
    without the cycle at which the bench reported an error."""
    line = re.sub(r"^\[\d+\] ", "", line.rstrip())
    line = re.sub(r"^(\s*ERROR) \d+: ", r"\1: ", line)
    return re.sub(r"^(%[\w-]+): \S+:\d+: ", r"\1: ", line)


def listed_lines(listing, test):
    lines = []
    for number, text in enumerate(listing.splitlines(), 1):
        if not text.strip():
            continue
        name, separator, line = text.strip().partition(": ")
        if not separator or not name or " " in name:
            raise ValueError(f"line {number} of the list is not 'test: line': {text}")
        if name == test:
            lines.append(line)
    return lines


def check(listed, log, status=None):
    """Every reason why the log is not exactly the listed miss, or none."""
    problems = []
    if not listed:
        return ["no lines are listed for this test"]
    if status == TIME_OUT:
        problems.append("the run was stopped at its time limit")

    lines = [line.rstrip() for line in log.splitlines()]
    while lines and not lines[-1].strip():
        lines.pop()

    # the run must end at the test's own verdict
    ended = (len(lines) >= 3 and VERDICT.match(lines[-3]) and STOP.match(lines[-2])
             and lines[-1] == ABORT)
    if not ended:
        last = lines[-1] if lines else "(empty log)"
        problems.append(f"the log does not end with the test's TEST FAILED verdict, so the test "
                        f"did not run to its end (last line: {last})")
        body = lines
    else:
        body = lines[:-2]

    seen = [normal(line) for line in body if FAILING.search(line)]
    count = ERROR_COUNT.search(lines[-3]) if ended else None
    errors = sum(line.startswith("ERROR") for line in seen)
    if count and int(count.group(1)) != errors:
        problems.append(f"the verdict counts {count.group(1)} errors, and the log has {errors} ERROR lines")

    # a listed line and a log line that differ only in their figures are reported as a pair
    missing = collections.Counter(listed) - collections.Counter(seen)
    extra = collections.Counter(seen) - collections.Counter(listed)
    for line in list(missing.elements()):
        shape = re.sub(r"\d+", "#", line)
        changed = next((other for other in extra.elements() if re.sub(r"\d+", "#", other) == shape), None)
        if changed is not None:
            problems.append(f"figure changed: listed '{line}', log has '{changed}'")
            missing[line] -= 1
            extra[changed] -= 1
    for line in missing.elements():
        problems.append(f"listed line not in the log: {line}")
    for line in extra.elements():
        problems.append(f"line not listed: {line}")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", required=True, help="the bench's known misses, one 'test: line' each")
    parser.add_argument("--test", required=True)
    parser.add_argument("--log", required=True)
    parser.add_argument("--status", type=int, help="exit status of the run")
    args = parser.parse_args()

    try:
        with open(args.list, encoding="utf-8") as file:
            listed = listed_lines(file.read(), args.test)
        with open(args.log, encoding="utf-8", errors="replace") as file:
            log = file.read()
    except (OSError, ValueError) as error:
        print(f"known miss of {args.test} not checked: {error}")
        return 1

    problems = check(listed, log, args.status)
    for problem in problems:
        print(f"  {problem}")
    if not problems:
        for line in listed:
            print(f"  known miss: {line}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
