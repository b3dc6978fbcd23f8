#!/usr/bin/env python3
"""Merge Verilator coverage of the top-level runs and report RTL line and branch figures and
the test plan's cover points. Exits 1 under the target, on a missed point or on missing data."""
import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

from known_list import known_with_prefix

TARGET = 90.0
EXCLUSIONS = "dv/coverage/exclusions.tsv"
COVER_POINTS = "dv/coverage/cover_points.tsv"


def read_tsv(path):
    rows = []
    with open(path) as table:
        for number, line in enumerate(table, 1):
            if not line.strip() or line.startswith("#"):
                continue
            rows.append((number, line.rstrip("\n").split("\t")))
    return rows[1:]


def parse_dat(path):
    """Yield (keys, count) for every point of a Verilator coverage file."""
    with open(path, errors="replace") as dat:
        for line in dat:
            if not line.startswith("C '"):
                continue
            body, count = line[3:].rsplit("' ", 1)
            keys = {}
            for item in body.split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    keys[key] = value
            yield keys, int(count)


def line_set(keys):
    # a line point names the lines of its block in S, as ranges
    spec = keys.get("S")
    if not spec:
        return [int(keys.get("l", 0))]
    lines = []
    for part in spec.split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.extend(range(int(low), int(high) + 1))
        elif part:
            lines.append(int(part))
    return lines


def assertion_start(path):
    with open(path) as source:
        for number, text in enumerate(source, 1):
            if text.strip() == "// assertions":
                return number
    return None


def load_exclusions():
    excluded = defaultdict(set)
    problems = []
    for number, row in read_tsv(EXCLUSIONS):
        if len(row) != 3 or not row[2].strip():
            problems.append(f"{EXCLUSIONS}:{number}: needs file, lines and reason")
            continue
        pattern, lines, _ = row
        files = sorted(glob.glob(pattern))
        if not files:
            problems.append(f"{EXCLUSIONS}:{number}: no file matches {pattern}")
        for path in files:
            total = sum(1 for _ in open(path))
            if lines == "assertions":
                start = assertion_start(path)
                if start is not None:
                    excluded[path].update(range(start, total + 1))
            elif re.fullmatch(r"\d+(-\d+)?", lines):
                low, _, high = lines.partition("-")
                excluded[path].update(range(int(low), int(high or low) + 1))
            else:
                problems.append(f"{EXCLUSIONS}:{number}: cannot read lines '{lines}'")
    return excluded, problems


def kind_of(keys):
    kind = keys.get("t", "")
    if kind:
        return kind
    page = keys.get("page", "")
    return page.split("/")[0].replace("v_", "")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--tests", required=True)
    args = parser.parse_args()
    failed = []

    # runs: every listed test must have run, and only the runner's KNOWN verdict excuses a failure
    names = [line.split()[0] for line in open(args.tests)
             if line.strip() and not line.startswith("#")]
    # the test runner's results, one line per test: name, verdict, wall and processor seconds
    verdicts = {}
    runs = os.path.join(args.dir, "logs", "results.txt")
    if os.path.exists(runs):
        for line in open(runs):
            words = line.split()
            if len(words) != 4:
                failed.append(f"cannot read '{line.strip()}' in {runs}")
            else:
                verdicts[words[0]] = words[1]
    for name in names:
        if name not in verdicts:
            failed.append(f"test {name} did not run")
        elif verdicts[name] not in ("PASS", "KNOWN"):
            failed.append(f"test {name} ended {verdicts[name]}, see {args.dir}/logs/{name}.log")
    dats = [os.path.join(args.dir, "dat", f"{n}.dat") for n in names
            if os.path.exists(os.path.join(args.dir, "dat", f"{n}.dat"))]
    for name in names:
        if verdicts.get(name) == "PASS" and not os.path.exists(os.path.join(args.dir, "dat", f"{name}.dat")):
            failed.append(f"test {name} passed but wrote no coverage data")
    if not dats:
        print("coverage: no coverage data")
        return 1

    merged = os.path.join(args.dir, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + dats, check=True,
                   stdout=subprocess.DEVNULL)

    excluded, problems = load_exclusions()
    failed.extend(problems)
    lines = defaultdict(int)
    branches = defaultdict(int)
    user = defaultdict(int)
    for keys, count in parse_dat(merged):
        path = os.path.relpath(keys.get("f", ""))
        kind = kind_of(keys)
        if kind == "user":
            # named by module and label, so that every instance adds to one count
            module = keys.get("page", "").split("/")[-1]
            user[f"{module}.{keys.get('o', '')}"] += count
            continue
        if not path.startswith("rtl/"):
            continue
        if kind == "line":
            for number in line_set(keys):
                if number not in excluded[path]:
                    lines[(path, number)] = max(lines[(path, number)], count)
        elif kind == "branch":
            number = int(keys.get("l", 0))
            if number not in excluded[path]:
                place = (path, number, keys.get("n", ""), keys.get("o", ""))
                branches[place] = max(branches[place], count)

    # figures per file, worst first
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in lines.items():
        per_file[path][0] += count > 0
        per_file[path][1] += 1
    for (path, *_), count in branches.items():
        per_file[path][2] += count > 0
        per_file[path][3] += 1
    report = os.path.join(args.dir, "uncovered.txt")
    with open(report, "w") as out:
        for (path, number), count in sorted(lines.items()):
            if count == 0:
                out.write(f"line {path}:{number}\n")
        for (path, number, column, comment), count in sorted(branches.items()):
            if count == 0:
                out.write(f"branch {path}:{number}:{column} {comment}\n")

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    print(f"{'file':40} {'lines':>14} {'branches':>14}")
    for path, (lh, lt, bh, bt) in sorted(per_file.items(),
                                          key=lambda item: percent(item[1][0], item[1][1])):
        print(f"{path:40} {lh:5}/{lt:<5} {percent(lh, lt):5.1f}% {bh:5}/{bt:<5} "
              f"{percent(bh, bt):5.1f}%")
    line_hit = sum(1 for c in lines.values() if c > 0)
    branch_hit = sum(1 for c in branches.values() if c > 0)
    line_pct = percent(line_hit, len(lines))
    branch_pct = percent(branch_hit, len(branches))
    print(f"coverage: lines {line_hit}/{len(lines)} {line_pct:.1f}%, "
          f"branches {branch_hit}/{len(branches)} {branch_pct:.1f}% (uncovered in {report})")
    if not lines or not branches:
        failed.append("no RTL line or branch points in the coverage data")
    if line_pct < TARGET:
        failed.append(f"line coverage {line_pct:.1f}% is under {TARGET:.0f}%")
    if branch_pct < TARGET:
        failed.append(f"branch coverage {branch_pct:.1f}% is under {TARGET:.0f}%")

    # test plan cover points
    logs = {}
    for name in names:
        path = os.path.join(args.dir, "logs", f"{name}.log")
        logs[name] = open(path, errors="replace").read() if os.path.exists(path) else ""
    hit_points = 0
    missed = []
    points = read_tsv(COVER_POINTS)
    for number, row in points:
        if len(row) != 4:
            failed.append(f"{COVER_POINTS}:{number}: needs id, source, key and description")
            continue
        ident, source, key, text = row
        if source == "log":
            pattern = re.compile(key, re.M)
            # a pattern without a group counts its matches
            count = sum(sum(int(group) for group in match.groups()) if pattern.groups else 1
                        for log in logs.values() for match in pattern.finditer(log))
        elif source == "cover":
            matching = [c for name, c in user.items() if name.endswith(key)]
            if not matching:
                failed.append(f"cover point {ident}: no cover property named {key}")
            count = sum(matching)
        elif source == "pass":
            count = int(verdicts.get(key) == "PASS")
        else:
            failed.append(f"{COVER_POINTS}:{number}: unknown source {source}")
            continue
        if count > 0:
            hit_points += 1
        else:
            missed.append(f"{ident} {text}")
        print(f"cover {ident:14} {'hit' if count > 0 else 'MISSED':6} {count:8} {text}")
    print(f"cover points: {hit_points} hit, {len(missed)} missed")
    # a miss listed as cover:ID in the known failures is reported, not failed
    known_misses = known_with_prefix("cover")
    for line in missed:
        ident = line.split()[0]
        if ident in known_misses:
            print(f"known miss: cover point {ident} ({known_misses[ident]})")
        else:
            failed.append(f"missed cover point {line}")

    for line in failed:
        print(f"coverage: {line}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
