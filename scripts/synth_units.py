#!/usr/bin/env python3
import re
import sys
from pathlib import Path

# submodules whose cells are also listed, by unit
PARTS = {"link_rx": "dcb_link_rx_hdr_pool", "filter": "dcb_filter_snoop"}


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"no {path.name}")
    return path.read_text(errors="replace")


# wall and processor seconds of one flow step
def elapsed(text, name):
    match = re.search(
        r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\. CPU time: user ([\d.]+) sys ([\d.]+)",
        text,
        re.M,
    )
    if not match:
        raise Missing(f"no elapsed time in {name}")
    hours, minutes, seconds, user, system = match.groups()
    return int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds), float(user) + float(system)


def unit_row(work, unit):
    failed = work / f"synth_{unit}.failed"
    if failed.is_file():
        status = failed.read_text().strip()
        if status in ("124", "137"):
            raise Missing("synthesis stopped at the time limit")
        raise Missing(f"synthesis failed with status {status}")
    if not (work / "results/asap7" / unit / "base/1_2_yosys.v").is_file():
        raise Missing("no netlist")

    logs = work / "logs/asap7" / unit / "base"
    row = {"seconds": 0.0, "cpu": 0.0}
    for name in ("1_1_yosys_canonicalize.log", "1_2_yosys.log"):
        text = read(logs / name)
        wall, cpu = elapsed(text, name)
        row["seconds"] += wall
        row["cpu"] += cpu
    script = re.search(r"^Using ABC (area|speed) script\.$", text, re.M)
    if not script:
        raise Missing("no ABC script in 1_2_yosys.log")
    row["script"] = script.group(1)

    text = read(work / "reports/asap7" / unit / "base/synth_stat.txt")
    # a unit without submodules has no hierarchy section
    top = re.search(r"^=== design hierarchy ===\n(.*)", text, re.M | re.S)
    if not top:
        top = re.search(rf"^=== dcb_{unit} ===\n(.*)", text, re.M | re.S)
    if not top:
        raise Missing("no design hierarchy or unit section in synth_stat.txt")
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", top.group(1), re.M)
    area = re.search(rf"^\s*Chip area for (?:top )?module '\\dcb_{unit}': ([\d.]+)$", top.group(1), re.M)
    if not cells or not area:
        raise Missing("no cells or area for the unit in synth_stat.txt")
    row["cells"] = int(cells.group(1))
    row["area"] = float(area.group(1))
    if unit in PARTS:
        # the hierarchy lists the part first with the cells under it, and the
        # flattened totals below list it again as one instance
        counts = re.findall(rf"^\s*(\d+)\s+\S+\s+{PARTS[unit]}\$\S+$", top.group(1), re.M)
        if not counts:
            raise Missing(f"no {PARTS[unit]} in synth_stat.txt")
        row["part"] = (PARTS[unit], int(counts[0]))

    text = read(work / f"sta_{unit}.log")
    wns = re.search(r"^wns (?:max )?(-?[\d.]+)", text, re.M)
    worst = re.search(r"^worst paths: slack start end\n(-?[\d.]+) (\S+) (\S+)$", text, re.M)
    if not wns or not worst:
        raise Missing(f"no worst slack or worst path in sta_{unit}.log")
    internal = re.search(r"^register to register: (-?[\d.]+) ", text, re.M)
    if not internal:
        raise Missing(f"no register to register slack in sta_{unit}.log")
    row["internal"] = float(internal.group(1))
    row["slack"] = float(worst.group(1))
    row["start"], row["end"] = worst.group(2), worst.group(3)
    return row


def main():
    work = Path(sys.argv[1])
    lines = [f"{'unit':<12} {'cells':>9} {'area um2':>10} {'slack ps':>9} {'reg-reg':>8} {'abc':>5} {'min':>4} {'cpu':>4}  worst path"]
    parts = []
    failed = 0
    for unit in sys.argv[2:]:
        try:
            row = unit_row(work, unit)
        except Missing as error:
            failed += 1
            lines.append(f"{unit:<12} FAILED: {error}")
            continue
        lines.append(
            f"{unit:<12} {row['cells']:>9,} {row['area']:>10.1f} {row['slack']:>9.1f} {row['internal']:>8.1f} {row['script']:>5} "
            f"{row['seconds'] / 60:>4.0f} {row['cpu'] / 60:>4.0f}  {row['start']} -> {row['end']}"
        )
        if "part" in row:
            parts.append(f"{row['part'][0]} in {unit}: {row['part'][1]:,} cells")
    table = "\n".join(lines + [""] + parts) + "\n"
    print(table, end="")
    (work / "table.txt").write_text(table)
    if failed:
        print(f"synth-units: {failed} units failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
