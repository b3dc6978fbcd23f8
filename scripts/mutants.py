#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs, applied to copies only).

draw UNIT COUNT TEST   append COUNT rows for UNIT to the table, lines drawn with shuf
run [UNIT ...]         apply each row of the named units to a copy of rtl/ and run its test
"""
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
WAIVERS = "dv/mutants/waivers.tsv"
HEADER = "id\tunit\tfile\tline\tkind\told\tnew\ttest\n"
SEED = "dunnville-ccb-mutants"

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


def unit_files(unit):
    names = sorted(f for f in os.listdir("rtl") if f.startswith(unit) and f.endswith(".sv"))
    return [os.path.join("rtl", f) for f in names]


def logic_end(lines):
    # lines after the assertions label belong to the checks, not the logic
    for number, text in enumerate(lines):
        if text.strip() == "// assertions":
            return number
    return len(lines)


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as table:
        rows = [line.rstrip("\n").split("\t") for line in table][1:]
    return rows


def draw(unit, count, test):
    rows = read_table()
    taken = {(row[2], row[3]) for row in rows}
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
    first = len(rows) + 1
    with open(TABLE, "a") as table:
        if not rows:
            table.write(HEADER)
        for offset, row in enumerate(added):
            table.write("\t".join([f"M{first + offset:02d}"] + row) + "\n")
    print(f"{unit}: {len(added)} rows added")


def make_command(test, build):
    # test names: unit-NAME.SIZE, top-one:TEST or test-regs
    if test.startswith("top-one:"):
        return ["make", "top-one", f"TEST={test.split(':', 1)[1]}", f"BUILD={build}", "JOBS=2"], \
            os.path.join(build, "tb", "Vtb_top")
    if test.startswith("unit-"):
        name, size = test[len("unit-"):].split(".")
        return ["make", test, f"BUILD={build}", "JOBS=2"], \
            os.path.join(build, f"unit_{name}_{size}", f"Vtb_{name}")
    return ["make", test, f"BUILD={build}", "JOBS=2"], os.path.join(build, "regs_header", "Vdcb_regs")


def run_one(row):
    ident, unit, path, number, kind, old, new, test = row
    work = os.path.join("build", "mutants", ident)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in ["rtl", "dv", "sw", "formal", "syn", "Makefile", "scripts"]:
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(work, item))
        else:
            shutil.copy(item, work)
    target = os.path.join(work, path)
    with open(target) as source:
        lines = source.read().split("\n")
    line = lines[int(number) - 1]
    if line.strip() != old:
        return ident, "stale"
    lines[int(number) - 1] = line.replace(old, new, 1)
    with open(target, "w") as source:
        source.write("\n".join(lines))
    command, binary = make_command(test, "build")
    try:
        result = subprocess.run(command, cwd=work, capture_output=True, timeout=1800)
    except subprocess.TimeoutExpired:
        return ident, "timeout"
    if not os.path.exists(os.path.join(work, binary)):
        return ident, "no-build"
    return ident, "killed" if result.returncode != 0 else "survived"


def run(units):
    from concurrent.futures import ThreadPoolExecutor
    rows = [row for row in read_table() if not units or row[1] in units]
    workers = max(1, (os.cpu_count() or 2) // 2)
    with ThreadPoolExecutor(max_workers=workers) as pool:
        results = list(pool.map(run_one, rows))
    waived = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as waivers:
            for line in waivers:
                if line.strip():
                    ident, reason = line.rstrip("\n").split("\t", 1)
                    waived[ident] = reason
    passed = 0
    for (ident, verdict), row in zip(results, rows):
        note = f" waived: {waived[ident]}" if verdict == "survived" and ident in waived else ""
        print(f"{ident} {row[1]} {verdict} ({row[7]}){note}")
        if verdict == "killed" or note:
            passed += 1
    print(f"mutants: {passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) and len(waived) <= 2 else 1


if __name__ == "__main__":
    if len(sys.argv) >= 5 and sys.argv[1] == "draw":
        draw(sys.argv[2], int(sys.argv[3]), sys.argv[4])
    elif len(sys.argv) >= 2 and sys.argv[1] == "run":
        sys.exit(run(sys.argv[2:]))
    else:
        print(__doc__)
        sys.exit(2)
