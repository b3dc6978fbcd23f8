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
        control_so_far = sum(1 for row in added if row[4] == "control")
        if kind == "control" and control_so_far >= wanted_control:
            continue
        if kind == "data" and len(added) - control_so_far >= count - wanted_control:
            continue
        for pattern, replacement in OPERATORS:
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


def run(units):
    rows = [row for row in read_table() if not units or row[1] in units]
    killed = 0
    survivors = []
    for row in rows:
        ident, unit, path, number, kind, old, new, test = row
        work = os.path.join("build", "mutants", ident)
        shutil.rmtree(work, ignore_errors=True)
        os.makedirs(work)
        for item in ["rtl", "dv", "Makefile", "scripts"]:
            if os.path.isdir(item):
                shutil.copytree(item, os.path.join(work, item))
            else:
                shutil.copy(item, work)
        target = os.path.join(work, path)
        with open(target) as source:
            lines = source.read().split("\n")
        line = lines[int(number) - 1]
        if line.strip() != old:
            print(f"{ident}: line changed, row is stale")
            survivors.append(ident)
            continue
        lines[int(number) - 1] = line.replace(old, new)
        with open(target, "w") as source:
            source.write("\n".join(lines))
        build = subprocess.run(["make", "-C", work, f"build-{test}"], capture_output=True)
        if build.returncode != 0:
            print(f"{ident}: does not build")
            survivors.append(ident)
            continue
        result = subprocess.run(["make", "-C", work, f"run-{test}"], capture_output=True)
        if result.returncode != 0:
            killed += 1
            print(f"{ident}: killed by {test}")
        else:
            survivors.append(ident)
            print(f"{ident}: survived {test}")
    print(f"mutants: {killed} passed, {len(survivors)} failed")
    return 0 if not survivors else 1


if __name__ == "__main__":
    if len(sys.argv) >= 5 and sys.argv[1] == "draw":
        draw(sys.argv[2], int(sys.argv[3]), sys.argv[4])
    elif len(sys.argv) >= 2 and sys.argv[1] == "run":
        sys.exit(run(sys.argv[2:]))
    else:
        print(__doc__)
        sys.exit(2)
