#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs, applied to copies only).

draw UNIT COUNT TEST   append COUNT rows for UNIT to the table, lines drawn with shuf
run [ID|UNIT ...]      build each testbench once with every row armed, then run each row's test
                       with only that row active
run --copies [...]     apply each row to its own copy of the tree instead, and build it there
                       (a row whose test is equiv:SBY:TASK is proved equivalent by that sby task,
                       with the faulty file in formal/mutant/ of a copy)
locate                 print where each row's old text is found now
apply ID DIR           copy the tree to DIR with the row applied, to try other tests on it
"""
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

from known_list import known_with_prefix

TABLE = "dv/mutants/mutants.tsv"
ANCHORS = "dv/mutants/anchors.tsv"
WAIVERS = "dv/mutants/waivers.tsv"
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

# mutant builds give up C++ optimization, which costs less than it saves on short tests
LIGHT_CXX = ["-MAKEFLAGS", "OPT_FAST=-O0", "-MAKEFLAGS", "OPT_SLOW=-O0", "-MAKEFLAGS", "OPT_GLOBAL=-O0"]
TIME_LIMIT = 2400
SIM_LIMIT = 1200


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


def flat(text):
    # Verible realigns lines, so rows and anchors are compared with spacing collapsed
    return " ".join(text.split())


def read_tsv(path):
    if not os.path.exists(path):
        return []
    with open(path) as table:
        return [line.rstrip("\n").split("\t") for line in table if line.strip()]


def read_table():
    return read_tsv(TABLE)[1:]


def neighbours(lines, index):
    before = next((flat(lines[k]) for k in range(index - 1, -1, -1) if lines[k].strip()), "")
    after = next((flat(lines[k]) for k in range(index + 1, len(lines)) if lines[k].strip()), "")
    return before, after


def locate(row, root="."):
    """Find the row's old text among its unit's files, whatever the moves since the draw.

    Several equal lines are told apart by the neighbouring lines kept in the anchor file,
    then by the file and line the row was drawn on.
    """
    ident, unit, path, number, _, old, _, _ = row
    anchors = {a[0]: [flat(text) for text in a[1:]] for a in read_tsv(ANCHORS)}
    files = unit_files(unit, root)
    if path not in files and os.path.exists(os.path.join(root, path)):
        files.append(path)
    found = []
    for name in files:
        with open(os.path.join(root, name)) as source:
            lines = source.read().split("\n")
        for index in range(logic_end(lines)):
            if flat(lines[index]) != flat(old):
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


def fault_line(row, text):
    """The located line with the row's fault in place."""
    if row[5] in text:
        return text.replace(row[5], row[6], 1)
    return text[:len(text) - len(text.lstrip())] + flat(row[6])


# One build per testbench holds every row of its tests, each behind a choice on a package
# variable that the run sets with +mutant=N. The choice exists only in the copy.
SELECT_PKG = "dcb_mutant_pkg"
SELECT_FILE = "rtl/dcb_mutant_pkg.sv"
CONTINUED = ("==", "!=", "||", "&&", "|", "&", "^", "?", ":", "+", "-", ")")


def depth_zero(text, characters):
    """Positions of the given characters outside every bracket of TEXT."""
    depth = 0
    found = []
    for index, char in enumerate(text):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char in characters:
            found.append(index)
    return found


def narrow(text, start, end, left, right):
    """Within TEXT[left:right], the part between separators that holds start..end."""
    low, high = left, right
    for cut in depth_zero(text[left:right], ";,"):
        if left + cut < start:
            low = left + cut + 1
        elif left + cut >= end:
            high = left + cut
            break
    return low, high


def enclosing(text, start, end):
    """The innermost bracketed expression of TEXT around start..end, or None."""
    depth = 0
    left = start - 1
    while left >= 0:
        if text[left] == ")":
            depth += 1
        elif text[left] == "(":
            if depth == 0:
                break
            depth -= 1
        left -= 1
    if left < 0:
        return None
    depth = 0
    right = end
    while right < len(text):
        if text[right] == "(":
            depth += 1
        elif text[right] == ")":
            if depth == 0:
                break
            depth -= 1
        right += 1
    if right == len(text):
        return None
    return narrow(text, start, end, left + 1, right)


def right_side(text, start, end):
    """The right-hand side of the assignment of TEXT that holds start..end, or None."""
    depth = 0
    index = 0
    while index < len(text):
        char = text[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=" and text[index - 1:index] not in ("=", "!", ">") \
                and text[index + 1:index + 2] != "=":
            low = index + 1
            stop = text.rfind(";")
            if low <= start and end <= stop:
                return low, stop
            return None
        index += 1
    return None


def arm(lines, index, row, number):
    """Put the row's fault behind its choice in LINES, in place; False when it cannot."""
    old = lines[index]
    new = fault_line(row, old)
    if new == old:
        return False
    # a line that continues an expression is armed together with the lines before it
    first = index
    while first > 0 and lines[first].strip().startswith(CONTINUED):
        first -= 1
    offset = sum(len(line) + 1 for line in lines[first:index])
    text = "\n".join(lines[first:index + 1])
    changed = text[:offset] + new
    head = 0
    while head < min(len(old), len(new)) and old[head] == new[head]:
        head += 1
    tail = 0
    while tail < min(len(old), len(new)) - head and old[-1 - tail] == new[-1 - tail]:
        tail += 1
    start, end = offset + head, offset + len(old) - tail
    span = enclosing(text, start, end) or right_side(text, start, end)
    if span is None:
        return False
    low, high = span
    grow = len(new) - len(old)
    choice = (f" ({SELECT_PKG}::active == {number} ? ({flat(changed[low:high + grow])})"
              f" : ({flat(text[low:high])}))")
    armed = text[:low] + choice + text[high:]
    # blank lines keep the numbering of the rest of the file
    armed = (armed + "\n" * (text.count("\n") - armed.count("\n"))).split("\n")
    if len(armed) != index + 1 - first:
        return False
    lines[first:index + 1] = armed
    return True


def arm_tree(rows, work):
    """Copy the tree to WORK and arm every row; return the verdicts of rows not armed."""
    copy_tree(work)
    verdicts = {}
    by_file = {}
    for row in rows:
        place = locate(row)
        if place is None:
            verdicts[row[0]] = ("gone", "")
        elif place == "ambiguous":
            verdicts[row[0]] = ("ambiguous", "")
        else:
            by_file.setdefault(place[0], []).append((row, place[1]))
    for path, items in by_file.items():
        target = os.path.join(work, path)
        with open(target) as source:
            lines = source.read().split("\n")
        for row, number in items:
            if not arm(lines, number - 1, row, int(row[0][1:])):
                verdicts[row[0]] = ("not-applied", f"{path}:{number}")
            else:
                verdicts[row[0]] = ("armed", f"{path}:{number}")
        last = max(k for k, line in enumerate(lines) if line.strip().startswith("endmodule"))
        lines.insert(last, f"  initial void'($value$plusargs(\"mutant=%d\", {SELECT_PKG}::active));")
        with open(target, "w") as source:
            source.write("\n".join(lines))
    with open(os.path.join(work, SELECT_FILE), "w") as package:
        package.write(f"package {SELECT_PKG};\n  int active = 0;\nendpackage\n")
    listing = os.path.join(work, "rtl", "dcb_top.f")
    with open(listing) as source:
        files = source.read()
    with open(listing, "w") as source:
        source.write(SELECT_FILE + "\n" + files)
    return verdicts


def verdict_of(result, text):
    if result == 0:
        return "survived"
    # a kill is a failed check, an assertion or the cycle watchdog, never a crash
    if re.search(r"^(\[\d+\] )?%(Fatal|Error)", text, re.M):
        return "killed"
    return "crash"


def simulate(command, work, log):
    """Run one simulation; return its exit code and output, or None at the time limit."""
    with open(log, "w") as out:
        try:
            result = subprocess.run(command, cwd=work, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=SIM_LIMIT).returncode
        except subprocess.TimeoutExpired:
            return None, ""
    with open(log, errors="replace") as out:
        return result, out.read()


def run_armed(rows, workers):
    """Build each testbench once with every row armed and run each row's test on it."""
    work = os.path.abspath(os.path.join(WORK, "armed"))
    logs = os.path.join(work, "logs")
    verdicts = arm_tree(rows, work)
    os.makedirs(logs)
    jobs = os.environ.get("JOBS", "2")
    flags = " ".join(["-Wall -Irtl --assert"] + LIGHT_CXX)
    results = {}
    runs = []
    baselines = {}

    # builds: the top testbench through one test, each unit testbench through its own run
    targets = []
    for row in rows:
        test = row[7]
        if verdicts[row[0]][0] != "armed":
            continue
        if test.startswith("top-one:"):
            name = test.split(":", 1)[1]
            args = test_args(name)
            if args is None:
                verdicts[row[0]] = ("no-test", verdicts[row[0]][1])
                continue
            if "top" not in targets:
                targets.append("top")
            runs.append((row, ["build/tb/Vtb_top"] + args, "top:" + name))
            baselines.setdefault("top:" + name, ["build/tb/Vtb_top"] + args)
        elif test.startswith("unit-") and "." in test:
            name, size = test[len("unit-"):].split(".", 1)
            if test not in targets:
                targets.append(test)
            runs.append((row, [f"build/unit_{name}_{size}/Vtb_{name}"], test))
        else:
            verdicts[row[0]] = ("no-test", verdicts[row[0]][1])
    def build(target):
        start = time.time()
        if target == "top":
            first = next(key for key in baselines)[len("top:"):]
            command = ["make", "top-one", f"TEST={first}"]
            binary = "build/tb/Vtb_top"
        else:
            command = ["make", target]
            name, size = target[len("unit-"):].split(".", 1)
            binary = f"build/unit_{name}_{size}/Vtb_{name}"
        with open(os.path.join(logs, f"build_{target}.log"), "w") as out:
            try:
                result = subprocess.run(command + [f"JOBS={jobs}", f"VFLAGS={flags}"], cwd=work,
                                        stdout=out, stderr=subprocess.STDOUT,
                                        timeout=TIME_LIMIT).returncode
            except subprocess.TimeoutExpired:
                result = None
        done = os.path.exists(os.path.join(work, binary))
        print(f"build {target}: {'done' if done else 'failed'} in {time.time() - start:.0f} s",
              flush=True)
        return target, done, result

    # the top testbench first, because it takes longest; a unit build also runs its
    # testbench with no row active, which is that test's baseline
    targets.sort(key=lambda target: target != "top")
    built = {}
    with ThreadPoolExecutor(max_workers=workers) as pool:
        for target, done, result in pool.map(build, targets):
            built[target] = done
            if target != "top":
                baselines[target] = result

    # every test first passes with no row active, then once per row
    def baseline(key):
        if not isinstance(baselines[key], list):
            return key, baselines[key] == 0
        if not built["top"]:
            return key, False
        result, _ = simulate(baselines[key], work, os.path.join(logs, f"base_{key[4:]}.log"))
        return key, result == 0

    def one(item):
        row, command, key = item
        start = time.time()
        result, text = simulate(command + [f"+mutant={int(row[0][1:])}"], work,
                                os.path.join(logs, f"{row[0]}.log"))
        verdict = "timeout" if result is None else verdict_of(result, text)
        return row[0], verdict, time.time() - start

    with ThreadPoolExecutor(max_workers=workers) as pool:
        passed = dict(pool.map(baseline, list(baselines)))
        ready = []
        for item in runs:
            row, _, key = item
            target = "top" if key.startswith("top:") else key
            if not built[target]:
                verdicts[row[0]] = ("no-build", verdicts[row[0]][1])
            elif not passed[key]:
                verdicts[row[0]] = ("base-failed", verdicts[row[0]][1])
            else:
                ready.append(item)
        for ident, verdict, seconds in pool.map(one, ready):
            results[ident] = (verdict, seconds)
    out = []
    for row in rows:
        verdict, place = verdicts[row[0]]
        if row[0] in results:
            verdict, seconds = results[row[0]]
        else:
            seconds = 0
        out.append((row[0], verdict, place, seconds))
    return out


def apply(row, work, beside=False):
    """Copy the tree to WORK with the row's fault in place, and return a verdict and place.

    With BESIDE the original file stays, and the faulty one goes to formal/mutant/ of the copy,
    where an equivalence task reads it next to the original.
    """
    place = locate(row)
    if place is None:
        return "gone", ""
    if place == "ambiguous":
        return "ambiguous", ""
    path, number = place
    copy_tree(work)
    target = os.path.join(work, path)
    with open(target) as source:
        lines = source.read().split("\n")
    text = lines[number - 1]
    lines[number - 1] = fault_line(row, text)
    if lines[number - 1] == text:
        return "not-applied", f"{path}:{number}"
    if beside:
        target = os.path.join(work, "formal", "mutant", os.path.basename(path))
        os.makedirs(os.path.dirname(target))
    with open(target, "w") as source:
        source.write("\n".join(lines))
    return "applied", f"{path}:{number}"


def run_equiv(row):
    """Prove the row equivalent to the design with the sby task named in its row."""
    ident = row[0]
    work = os.path.abspath(os.path.join(WORK, ident))
    log = os.path.abspath(os.path.join(WORK, f"{ident}.log"))
    start = time.time()
    verdict, place = apply(row, work, beside=True)
    if verdict != "applied":
        return ident, verdict, place, 0
    _, name, task = row[7].split(":")
    with open(log, "w") as out:
        try:
            subprocess.run(["sby", "-f", "-d", os.path.join(work, "proof"), f"{name}.sby", task],
                           cwd=os.path.join(work, "formal"), stdout=out, stderr=subprocess.STDOUT,
                           timeout=TIME_LIMIT)
        except subprocess.TimeoutExpired:
            return ident, "timeout", place, time.time() - start
    with open(log, errors="replace") as out:
        status = re.findall(r"DONE \((\w+)", out.read())
    # a failed proof leaves the row a survivor, and an undecided one is no verdict
    verdict = {"PASS": "equivalent", "FAIL": "survived", "TIMEOUT": "timeout"}.get(
        status[-1] if status else "", "crash")
    if verdict == "equivalent":
        shutil.rmtree(work, ignore_errors=True)
    return ident, verdict, place, time.time() - start


def is_equiv(row):
    return row[7].startswith("equiv:") and row[7].count(":") == 2


def run_one(row):
    ident, test = row[0], row[7]
    if is_equiv(row):
        return run_equiv(row)
    work = os.path.join(WORK, ident)
    log = os.path.join(WORK, f"{ident}.log")
    start = time.time()
    verdict, place = apply(row, work)
    if verdict != "applied":
        return ident, verdict, place, 0
    verdict = build_and_run(test, os.path.abspath(work), os.path.abspath(log))
    if verdict in ("killed", "survived"):
        shutil.rmtree(work, ignore_errors=True)
    return ident, verdict, place, time.time() - start


def run(selection):
    copies = "--copies" in selection
    selection = [word for word in selection if word != "--copies"]
    rows = [row for row in read_table()
            if not selection or row[0] in selection or row[1] in selection]
    os.makedirs(WORK, exist_ok=True)
    workers = int(os.environ.get("MUTANT_WORKERS", max(1, (os.cpu_count() or 2) // 2)))
    start = time.time()
    if copies:
        results = run_copies(rows, workers)
    else:
        tested = [row for row in rows if not is_equiv(row)]
        proved = [row for row in rows if is_equiv(row)]
        done = {result[0]: result for result in (run_armed(tested, workers) if tested else [])}
        done.update({row[0]: run_equiv(row) for row in proved})
        results = [done[row[0]] for row in rows]
    return report(rows, results, workers, time.time() - start)


def run_copies(rows, workers):
    """Apply each row to its own copy of the tree, and build and run its test there."""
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
    return [done[row[0]] for row in rows]


def report(rows, results, workers, wall):
    waived = {w[0]: w[1] for w in read_tsv(WAIVERS) if len(w) >= 2 and w[0] != "id"}
    # a survivor listed as mutant:ID in the known failures still needs a test; it is
    # reported with its reason and does not fail the run
    known = known_with_prefix("mutant")
    counts = {"killed": 0, "equivalent": 0, "survived": 0, "waived": 0, "known": 0, "failed": 0}
    for (ident, verdict, place, seconds), row in zip(results, rows):
        note = ""
        if verdict == "killed":
            counts["killed"] += 1
        elif verdict == "equivalent":
            counts["equivalent"] += 1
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
    print(f"mutants: {len(rows)} rows, {counts['killed']} killed, "
          f"{counts['equivalent']} proved equivalent, {counts['survived']} survived, "
          f"{counts['waived']} waived, {counts['known']} known survivors, {counts['failed']} not run")
    print(f"mutants: {wall:.0f} s wall time with {workers} workers")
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
    elif len(sys.argv) == 4 and sys.argv[1] == "apply":
        chosen = [row for row in read_table() if row[0] == sys.argv[2]]
        if not chosen:
            print(f"no row {sys.argv[2]}")
            sys.exit(2)
        verdict, place = apply(chosen[0], sys.argv[3])
        print(f"{sys.argv[2]} {verdict} at {place or '-'} in {sys.argv[3]}")
        sys.exit(0 if verdict == "applied" else 1)
    else:
        print(__doc__)
        sys.exit(2)
