#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs, applied to copies only).

draw UNIT COUNT TEST   append COUNT rows for UNIT to the table, lines drawn with shuf
run [ID|UNIT ...]      apply each row to a copy of rtl/ and run the test named in its row
locate                 print where each row's old text is found now
"""
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

TABLE = "dv/mutants/mutants.tsv"
ANCHORS = "dv/mutants/anchors.tsv"
WAIVERS = "dv/mutants/waivers.tsv"
KNOWN_FAILURES = "dv/tests/known_failures.list"
TESTS = "dv/tests/tests.list"
WORK = "build/mutants"
HEADER = "id\tunit\tfile\tline\tkind\told\tnew\ttest\n"
SEED = "dunnville-ccb-mutants"
MAX_WAIVED = 2

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", "<"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\+ 1'b1", "- 1'b1"),
    (r"!(?=[a-z_(])", ""),
    (r"~(?=[a-z_(])", ""),
]

CONTROL_WORDS = re.compile(r"\b(if|case|valid|ready|state|free|busy|full|empty|grant|live|stale|"
                           r"expect|credit|count|alloc|pop|push)\w*")
# a nonblocking assignment, whose arrow is not a comparison
NONBLOCKING = re.compile(r"^\s*(?:(?:else\s+)?if\s*\(.*\)\s*|else\s+)?[A-Za-z_][\w\[\]\.:+\-\s']*<=")
SKIP = re.compile(r"^\s*(//|assert|assume|cover|property|endproperty|a_|@|\$|`|input|output|"
                  r"localparam|parameter|typedef|import|module|endmodule|function|endfunction)")

# a mutant build gives up C++ optimization, which costs less than it saves on one short test
LIGHT_CXX = ["-MAKEFLAGS", "OPT_FAST=-O0", "-MAKEFLAGS", "OPT_SLOW=-O0", "-MAKEFLAGS", "OPT_GLOBAL=-O0"]
TIME_LIMIT = 2400


def unit_files(unit, root="."):
    names = sorted(f for f in os.listdir(os.path.join(root, "rtl"))
                   if f.startswith(unit) and f.endswith(".sv"))
    return [os.path.join("rtl", f) for f in names]


def logic_end(lines):
    # lines after the assertions label belong to the checks, not the logic
    for number, text in enumerate(lines):
        if text.strip() == "// assertions":
            return number
    return len(lines)


def read_tsv(path):
    if not os.path.exists(path):
        return []
    with open(path) as table:
        return [line.rstrip("\n").split("\t") for line in table if line.strip()]


def read_table():
    return read_tsv(TABLE)[1:]


def neighbours(lines, index):
    before = next((lines[k].strip() for k in range(index - 1, -1, -1) if lines[k].strip()), "")
    after = next((lines[k].strip() for k in range(index + 1, len(lines)) if lines[k].strip()), "")
    return before, after


def locate(row, root="."):
    """Find the row's old text among its unit's files, whatever the moves since the draw.

    Several equal lines are told apart by the neighbouring lines kept in the anchor file,
    then by the file and line the row was drawn on.
    """
    ident, unit, path, number, _, old, _, _ = row
    anchors = {a[0]: a[1:] for a in read_tsv(ANCHORS)}
    files = unit_files(unit, root)
    if path not in files and os.path.exists(os.path.join(root, path)):
        files.append(path)
    found = []
    for name in files:
        with open(os.path.join(root, name)) as source:
            lines = source.read().split("\n")
        for index in range(logic_end(lines)):
            if lines[index].strip() != old:
                continue
            before, after = neighbours(lines, index)
            score = 0
            if ident in anchors:
                score += 2 * (before == anchors[ident][0]) + 2 * (after == anchors[ident][1])
            score += name == path
            found.append((-score, abs(index + 1 - int(number)) if name == path else 1 << 30,
                          name, index + 1))
    if not found:
        return None
    found.sort()
    if len(found) > 1 and found[0][:2] == found[1][:2]:
        return "ambiguous"
    return found[0][2], found[0][3]


def draw(unit, count, test):
    rows = read_table()
    taken = {(row[2], row[3]) for row in rows}
    for row in rows:
        place = locate(row)
        if isinstance(place, tuple):
            taken.add((place[0], str(place[1])))
    candidates = []
    for path in unit_files(unit):
        with open(path) as source:
            lines = source.read().split("\n")
        for number in range(logic_end(lines)):
            candidates.append(f"{path}:{number + 1}")
    order = subprocess.run(["shuf", "--random-source=/dev/stdin", "-e"] + candidates,
                           input=(SEED + unit).encode() * 4096, capture_output=True,
                           check=True).stdout.decode().split()
    wanted_control = (count + 1) // 2
    added = []
    for place in order:
        if len(added) == count:
            break
        path, number = place.rsplit(":", 1)
        if (path, number) in taken:
            continue
        with open(path) as source:
            text = source.read().split("\n")[int(number) - 1]
        if SKIP.match(text) or not text.strip():
            continue
        kind = "control" if CONTROL_WORDS.search(text) else "data"
        control_so_far = sum(1 for row in added if row[3] == "control")
        if kind == "control" and control_so_far >= wanted_control:
            continue
        if kind == "data" and len(added) - control_so_far >= count - wanted_control:
            continue
        for pattern, replacement in OPERATORS:
            if pattern.startswith("<=") and NONBLOCKING.match(text):
                continue
            if re.search(pattern, text):
                new = re.sub(pattern, replacement, text, count=1)
                added.append([unit, path, number, kind, text.strip(), new.strip(), test])
                break
    # ids are never reused, so a removed row leaves a gap
    first = max((int(row[0][1:]) for row in rows), default=0) + 1
    with open(TABLE, "a") as table:
        if not rows:
            table.write(HEADER)
        for offset, row in enumerate(added):
            table.write("\t".join([f"M{first + offset:02d}"] + row) + "\n")
    with open(ANCHORS, "a") as anchors:
        for offset, row in enumerate(added):
            with open(row[1]) as source:
                lines = source.read().split("\n")
            before, after = neighbours(lines, int(row[2]) - 1)
            anchors.write(f"M{first + offset:02d}\t{before}\t{after}\n")
    print(f"{unit}: {len(added)} rows added")


def test_args(name):
    for line in read_tsv(TESTS):
        words = line[0].split()
        if words and words[0] == name:
            return words[1:]
    return None


def make_command(test):
    """The row's make target and the binary it builds, or None for an unknown test."""
    cache = ["-MAKEFLAGS", "OBJCACHE=ccache"] if shutil.which("ccache") else []
    light = " ".join(["-Wall -Irtl --assert"] + LIGHT_CXX + cache)
    common = ["JOBS=2", f"VFLAGS={light}"]
    if test.startswith("top-one:"):
        name = test.split(":", 1)[1]
        if test_args(name) is None:
            return None
        return ["make", "top-one", f"TEST={name}"] + common, os.path.join("build", "tb", "Vtb_top")
    if test.startswith("unit-"):
        name, size = test[len("unit-"):].split(".")
        return ["make", test] + common, os.path.join("build", f"unit_{name}_{size}", f"Vtb_{name}")
    return None


def build_and_run(test, work, log):
    """Build the row's test in the copy and run it, and return a verdict."""
    target = make_command(test)
    if target is None:
        return "no-test"
    command, binary = target
    with open(log, "w") as out:
        try:
            result = subprocess.run(command, cwd=work, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=TIME_LIMIT)
        except subprocess.TimeoutExpired:
            return "timeout"
    if not os.path.exists(os.path.join(work, binary)):
        return "no-build"
    if result.returncode == 0:
        return "survived"
    with open(log, errors="replace") as out:
        text = out.read()
    # a kill is a failed check, an assertion or the cycle watchdog, never a crash
    if re.search(r"^(\[\d+\] )?%(Fatal|Error)", text, re.M):
        return "killed"
    return "crash"


def copy_tree(work):
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in ["rtl", "dv", "sw", "scripts", "formal", "syn", "Makefile"]:
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(work, item))
        elif os.path.exists(item):
            shutil.copy(item, work)


def run_one(row):
    ident, test = row[0], row[7]
    work = os.path.join(WORK, ident)
    log = os.path.join(WORK, f"{ident}.log")
    start = time.time()
    place = locate(row)
    if place is None:
        return ident, "gone", "", 0
    if place == "ambiguous":
        return ident, "ambiguous", "", 0
    path, number = place
    copy_tree(work)
    target = os.path.join(work, path)
    with open(target) as source:
        lines = source.read().split("\n")
    text = lines[number - 1]
    lines[number - 1] = text.replace(row[5], row[6], 1)
    if lines[number - 1] == text:
        return ident, "not-applied", f"{path}:{number}", 0
    with open(target, "w") as source:
        source.write("\n".join(lines))
    verdict = build_and_run(test, os.path.abspath(work), os.path.abspath(log))
    if verdict in ("killed", "survived"):
        shutil.rmtree(work, ignore_errors=True)
    return ident, verdict, f"{path}:{number}", time.time() - start


def run(selection):
    rows = [row for row in read_table()
            if not selection or row[0] in selection or row[1] in selection]
    os.makedirs(WORK, exist_ok=True)
    workers = int(os.environ.get("MUTANT_WORKERS", max(1, (os.cpu_count() or 2) // 2)))
    # the testbench objects are the same in every copy, so with ccache the first top-level
    # build fills the cache alone and the others reuse it
    os.environ.setdefault("CCACHE_DIR", os.path.abspath(os.path.join(WORK, "ccache")))
    first = [row for row in rows if row[7].startswith("top-one:")][:1]
    if not shutil.which("ccache"):
        first = []
    done = {row[0]: run_one(row) for row in first}
    with ThreadPoolExecutor(max_workers=workers) as pool:
        rest = dict(zip([row[0] for row in rows if row[0] not in done],
                        pool.map(run_one, [row for row in rows if row[0] not in done])))
    done.update(rest)
    results = [done[row[0]] for row in rows]
    waived = {w[0]: w[1] for w in read_tsv(WAIVERS) if len(w) >= 2 and w[0] != "id"}
    # a survivor listed as mutant:ID in the known failures still needs a test; it is
    # reported with its reason and does not fail the run
    known = {line.split()[0][len("mutant:"):]: line.split(None, 1)[1].strip()
             for line in open(KNOWN_FAILURES)
             if line.startswith("mutant:") and len(line.split(None, 1)) == 2}
    counts = {"killed": 0, "survived": 0, "waived": 0, "known": 0, "failed": 0}
    for (ident, verdict, place, seconds), row in zip(results, rows):
        note = ""
        if verdict == "killed":
            counts["killed"] += 1
        elif verdict == "survived" and ident in waived:
            counts["waived"] += 1
            note = f" waived: {waived[ident]}"
        elif verdict == "survived" and ident in known:
            counts["known"] += 1
            note = f" known survivor: {known[ident]}"
        elif verdict == "survived":
            counts["survived"] += 1
        else:
            counts["failed"] += 1
        print(f"{ident} {row[1]} {verdict} at {place or '-'} ({row[7]}, {seconds:.0f} s){note}")
    print(f"mutants: {len(rows)} rows, {counts['killed']} killed, {counts['survived']} survived, "
          f"{counts['waived']} waived, {counts['known']} known survivors, {counts['failed']} not run")
    ok = counts["survived"] == 0 and counts["failed"] == 0 and len(waived) <= MAX_WAIVED
    return 0 if ok and rows else 1


def show():
    for row in read_table():
        print(row[0], row[2], row[3], locate(row))


if __name__ == "__main__":
    if len(sys.argv) >= 5 and sys.argv[1] == "draw":
        draw(sys.argv[2], int(sys.argv[3]), sys.argv[4])
    elif len(sys.argv) >= 2 and sys.argv[1] == "run":
        sys.exit(run(sys.argv[2:]))
    elif len(sys.argv) == 2 and sys.argv[1] == "locate":
        show()
    else:
        print(__doc__)
        sys.exit(2)
