#!/usr/bin/env python3
"""Run the known-miss check on crafted logs that it must excuse or refuse."""
import pathlib
import subprocess
import sys
import tempfile

sys.path.insert(0, str(pathlib.Path(__file__).parent))
import known_miss  # noqa: E402

LISTING = """\
arbitration: ERROR 40312: cpu round trip 5 took 6020 cycles under dma read load
arbitration: ERROR 58840: cpu round trip 8 took 6008 cycles under dma read load
arbitration: %Fatal: Assertion failed in TOP.bench: TEST FAILED with 2 errors
other: ERROR 100: something else
"""

HEAD = """\
test arbitration
ERROR 40312: cpu round trip 5 took 6020 cycles under dma read load
ERROR 58840: cpu round trip 8 took 6008 cycles under dma read load
121933 cycles, 4242 tlps delivered, 112 host responses checked
"""

VERDICT = "[243866] %Fatal: bench_pkg.sv:406: Assertion failed in TOP.bench: TEST FAILED with 2 errors\n"
END = "%Error: dv/bench/bench_pkg.sv:406: Verilog $stop\nAborting...\n"
GOOD = HEAD + VERDICT + END


def edit(text, old, new):
    assert old in text, old
    return text.replace(old, new, 1)


# each case: name, log, exit status, whether it is excused, text its report must hold
CASES = [
    ("listed miss", GOOD, 134, True, ""),
    ("changed figure", edit(GOOD, "6020 cycles", "6021 cycles"), 134, False,
     "log has 'ERROR 40312: cpu round trip 5 took 6021 cycles"),
    ("round trip of 60,000 cycles", edit(GOOD, "6008 cycles", "60000 cycles"), 134, False,
     "took 60000 cycles"),
    ("changed cycle stamp", edit(GOOD, "ERROR 58840", "ERROR 58841"), 134, False, "ERROR 58841"),
    ("extra error", edit(GOOD, "121933 cycles", "ERROR 90000: cpu read data byte 3 is 00, expected 5a\n121933 cycles")
     .replace("2 errors", "3 errors"), 134, False, "line not listed: ERROR 90000: cpu read data byte 3"),
    ("extra error, old count", edit(GOOD, "121933 cycles", "ERROR 90000: lost request\n121933 cycles"), 134, False,
     "line not listed: ERROR 90000: lost request"),
    ("listed line dropped", edit(GOOD, "ERROR 58840: cpu round trip 8 took 6008 cycles under dma read load\n", ""),
     134, False, "listed line not in the log: ERROR 58840"),
    ("listed line dropped, count follows",
     edit(GOOD, "ERROR 58840: cpu round trip 8 took 6008 cycles under dma read load\n", "")
     .replace("2 errors", "1 errors"), 134, False, "listed line not in the log: ERROR 58840"),
    ("verdict removed", edit(GOOD, VERDICT, ""), 134, False, "did not run to its end"),
    ("assertion", edit(GOOD, "121933 cycles",
                       "[201000] %Error: wk_fifo_chk.sv:40: Assertion failed in TOP.bench.fifo: "
                       "'assert property' failed.\n121933 cycles"), 134, False,
     "line not listed: %Error: Assertion failed in TOP.bench.fifo"),
    ("assertion that stops the run", HEAD + "[201000] %Error: wk_fifo_chk.sv:40: Assertion failed in TOP.bench.fifo: "
     "'assert property' failed.\n%Error: dv/chk/wk_fifo_chk.sv:40: Verilog $stop\nAborting...\n", 134, False,
     "did not run to its end"),
    ("watchdog", HEAD + "ERROR 600000: watchdog expired in test arbitration\n"
     "[1200000] %Fatal: bench.sv:330: Assertion failed in TOP.bench: watchdog\n"
     "%Error: dv/bench/bench.sv:330: Verilog $stop\nAborting...\n", 134, False, "did not run to its end"),
    ("error limit", HEAD + "[243866] %Fatal: tb_pkg.sv:89: Assertion failed in TOP.bench: TEST FAILED after 100 errors\n"
     + END, 134, False, "line not listed: %Fatal: Assertion failed in TOP.bench: TEST FAILED after 100 errors"),
    ("time-out", HEAD, 124, False, "time limit"),
    ("time-out after the verdict", GOOD, 124, False, "time limit"),
    ("crash", HEAD + "Segmentation fault\n", 139, False, "did not run to its end"),
    ("empty log", "", 134, False, "did not run to its end"),
    ("warning", edit(GOOD, "121933 cycles", "%Warning: bench.sv:12: assigned width\n121933 cycles"), 134, False,
     "line not listed: %Warning: assigned width"),
    ("more after the abort", GOOD + "ERROR 250000: late error\n", 134, False, "did not run to its end"),
]


def run_case(name, log, status, excused, expected, failures):
    problems = known_miss.check(known_miss.listed_lines(LISTING, "arbitration"), log, status)
    if excused and problems:
        failures.append(f"{name}: refused the listed miss: {problems}")
    elif not excused and not problems:
        failures.append(f"{name}: excused a log that differs from the list")
    elif expected and not any(expected in problem for problem in problems):
        failures.append(f"{name}: report does not name '{expected}': {problems}")


def main():
    failures = []
    for case in CASES:
        run_case(*case, failures)

    # the list itself
    if known_miss.check(known_miss.listed_lines(LISTING, "unlisted"), GOOD, 134) == []:
        failures.append("excused a test with no listed lines")
    try:
        known_miss.listed_lines("arbitration ERROR 1: no separator\n", "arbitration")
        failures.append("took a list line without 'test: '")
    except ValueError:
        pass

    # the command line, as the test loop calls it
    script = pathlib.Path(__file__).parent / "known_miss.py"
    with tempfile.TemporaryDirectory() as folder:
        listing = pathlib.Path(folder) / "list.txt"
        listing.write_text(LISTING)
        for name, log, expected in (("listed miss", GOOD, 0), ("verdict removed", HEAD + END, 1)):
            path = pathlib.Path(folder) / "run.log"
            path.write_text(log)
            result = subprocess.run([sys.executable, str(script), "--list", str(listing), "--test", "arbitration",
                                     "--log", str(path), "--status", "134"], capture_output=True, text=True)
            if result.returncode != expected:
                failures.append(f"command line, {name}: status {result.returncode}, expected {expected}")
        result = subprocess.run([sys.executable, str(script), "--list", str(listing), "--test", "arbitration",
                                 "--log", str(pathlib.Path(folder) / "missing.log")], capture_output=True, text=True)
        if result.returncode == 0:
            failures.append("command line: excused a missing log")

    for failure in failures:
        print(f"FAIL known-miss check: {failure}")
    if failures:
        return 1
    print(f"PASS known-miss check, {len(CASES) + 5} cases")
    return 0


if __name__ == "__main__":
    sys.exit(main())
