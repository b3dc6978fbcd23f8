"""Entries of the known-failures list, shared by the test runner and the coverage and mutant scripts.

A test entry reads NAME CHECK REASON. CHECK is one word that must appear in the test's first
failure line, so a listed test that fails on anything else still fails the run.
"""

import os
import sys

KNOWN_FAILURES = "dv/tests/known_failures.list"
FAILURE_MARKS = ("FAIL ", "%Error", "Assertion failed")


def read_known(path=KNOWN_FAILURES):
    """Every entry's name with the rest of its line, empty when the line gives none."""
    entries = {}
    with open(path) as listing:
        for line in listing:
            if line.startswith("#"):
                continue
            words = line.split(None, 1)
            if words:
                entries[words[0]] = words[1].strip() if len(words) == 2 else ""
    return entries


def known_with_prefix(prefix, path=KNOWN_FAILURES):
    """Entries named PREFIX:ID that give a reason, keyed by ID."""
    return {name[len(prefix) + 1:]: reason for name, reason in read_known(path).items()
            if name.startswith(prefix + ":") and reason}


def known_tests(path=KNOWN_FAILURES):
    """Test entries as NAME: (CHECK, REASON); an entry without both is kept with an empty check."""
    tests = {}
    for name, rest in read_known(path).items():
        if ":" in name:
            continue
        words = rest.split(None, 1)
        tests[name] = (words[0], words[1]) if len(words) == 2 else ("", rest)
    return tests


def first_failure(log, verdict):
    """The first failure line of a test log; a run cut off by the runner counts as TIMEOUT."""
    if verdict == "TIMEOUT":
        return "TIMEOUT: cut off by the test runner"
    try:
        with open(log, errors="replace") as text:
            for line in text:
                if any(mark in line for mark in FAILURE_MARKS):
                    return line.strip()
    except OSError:
        return "no log"
    return "no failure line in the log"


def judge(name, verdict, log, tests):
    """KNOWN for a listed test that failed on its listed check, else the verdict and a note."""
    if name not in tests:
        return verdict, ""
    check, reason = tests[name]
    if verdict == "PASS":
        return "FAIL", f"listed as a known failure ({check}) but passed: take it off the list"
    line = first_failure(log, verdict)
    if not check:
        return "FAIL", f"known-failure entry names no check; first failure: {line}"
    if check not in line:
        return "FAIL", f"listed for {check} but failed first on: {line}"
    return "KNOWN", f"{check}: {reason}"


def main():
    """judge RESULTS LOGDIR: rewrite the runner's verdicts with KNOWN and print each failure."""
    results, logdir = sys.argv[2], sys.argv[3]
    tests = known_tests()
    rows = []
    failed = 0
    known = 0
    for line in open(results):
        words = line.split()
        if len(words) != 4:
            print(f"FAILED: cannot read '{line.strip()}' in {results}")
            failed += 1
            continue
        name, verdict = words[0], words[1]
        log = f"{logdir}/{name}.log"
        if os.path.exists(log):
            verdict, note = judge(name, verdict, log, tests)
        else:
            verdict, note = "FAIL", "no log"
        rows.append(" ".join([name, verdict] + words[2:]))
        if verdict == "KNOWN":
            known += 1
            print(f"known failure: {name} ({note})")
        elif verdict != "PASS":
            failed += 1
            print(f"FAILED: {name} {verdict} after {words[2]} s (log {log})")
            print(f"  {note or first_failure(log, verdict)}")
    with open(results, "w") as out:
        out.write("".join(row + "\n" for row in rows))
    print(f"known failures run and listed: {known}")
    return 1 if failed else 0


if __name__ == "__main__" and len(sys.argv) == 4 and sys.argv[1] == "judge":
    sys.exit(main())
