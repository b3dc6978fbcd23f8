#!/usr/bin/env python3
import re
import sys
from pathlib import Path

CHECKS = [("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold")]


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"no {path.name}")
    return path.read_text(errors="replace")


def summary(path):
    text = read(path)
    values = {}
    match = re.search(r"^stage (cts|finish)$", text, re.M)
    if not match:
        raise Missing(f"no stage in {path.name}")
    values["stage"] = match.group(1)
    for key in ("cells", "macros", "unrouted"):
        match = re.search(rf"^{key} (\d+)$", text, re.M)
        if not match:
            raise Missing(f"no {key} in {path.name}")
        values[key] = int(match.group(1))
    for corner, check in CHECKS:
        match = re.search(
            rf"^{corner} {check} wns (-?[\d.]+) tns (-?[\d.]+) endpoints (\d+)$", text, re.M
        )
        if not match:
            raise Missing(f"no {corner} {check} slack in {path.name}")
        values[corner, check] = (float(match.group(1)), float(match.group(2)))
    match = re.search(r"^WC setup internal wns (-?[\d.]+)$", text, re.M)
    if not match:
        raise Missing(f"no register to register slack in {path.name}")
    values["internal"] = float(match.group(1))
    values["paths"] = re.findall(r"^path (\S+) (\S+) (\S+) (\S+) (\S+)$", text, re.M)
    return values


def route_violations(path):
    counts = re.findall(r"Number of violations = (\d+)", read(path))
    if not counts:
        raise Missing(f"no violation count in {path.name}")
    return int(counts[-1])


def resources(log_dir):
    seconds = 0.0
    peak = 0
    logs = sorted(log_dir.glob("*.log"))
    if not logs:
        raise Missing("no logs")
    for log in logs:
        for elapsed, memory in re.findall(
            r"Elapsed time: ([\d:.]+)\[h:\]min:sec.*Peak memory: (\d+)KB", log.read_text(errors="replace")
        ):
            parts = [float(p) for p in elapsed.split(":")]
            seconds += sum(p * 60**i for i, p in enumerate(reversed(parts)))
            peak = max(peak, int(memory))
    return seconds, peak


def check_unit(work, unit, size):
    reports = work / "reports" / "asap7" / unit / size
    logs = work / "logs" / "asap7" / unit / size
    values = summary(reports / "pnr_summary.rpt")
    layout = work / "results" / "asap7" / unit / size
    layout /= "4_cts.odb" if values["stage"] == "cts" else "6_final.odb"
    if not layout.is_file() or layout.stat().st_mtime > (reports / "pnr_summary.rpt").stat().st_mtime:
        raise Missing(f"no {layout.name}, or pnr_summary.rpt is older")
    values["wall"], values["memory"] = resources(logs)
    failures = []
    if values["stage"] == "cts":
        values["drc"] = "-"
        failures.append("stopped after CTS, placement parasitics")
    else:
        values["drc"] = route_violations(logs / "5_2_route.log")
    if values["drc"] not in (0, "-"):
        failures.append(f"{values['drc']} DRC")
    if values["unrouted"]:
        failures.append(f"{values['unrouted']} unrouted")
    for corner, check in CHECKS:
        if values[corner, check][0] < 0:
            failures.append(f"{corner} {check}")
    return values, failures


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_check.py WORK_DIR UNIT:SIZE...")
    work = Path(sys.argv[1])
    print(
        f"{'unit':<18} {'size':<34} {'cells':>7} {'WC setup WNS/TNS (ps)':>22} "
        f"{'reg-reg':>8} {'BC hold':>8} {'WC hold':>8} {'BC setup':>9} {'DRC':>5} {'unrouted':>8} "
        f"{'wall':>6} {'GB':>5}  result"
    )
    failed = []
    for item in sys.argv[2:]:
        unit, size = item.split(":", 1)
        try:
            values, failures = check_unit(work, unit, size)
        except Missing as error:
            print(f"{unit:<18} {size:<34} missing: {error}")
            failed.append(unit)
            continue
        wns, tns = values["WC", "setup"]
        print(
            f"{unit:<18} {size:<34} {values['cells']:>7} {wns:>10.1f} {tns:>11.1f} "
            f"{values['internal']:>8.1f} {values['BC', 'hold'][0]:>8.1f} {values['WC', 'hold'][0]:>8.1f} "
            f"{values['BC', 'setup'][0]:>9.1f} {values['drc']:>5} {values['unrouted']:>8} "
            f"{values['wall'] / 3600:>5.1f}h {values['memory'] / 2**20:>5.1f}  "
            f"{'fail: ' + ', '.join(failures) if failures else 'pass'}"
        )
        if failures:
            failed.append(unit)
            for corner, check, slack, start, end in values["paths"]:
                if float(slack) < 0:
                    print(f"    {corner} {check} {slack:>9} {start} -> {end}")
    if failed:
        sys.exit(f"pnr: {len(failed)} of {len(sys.argv) - 2} units fail: {' '.join(failed)}")


if __name__ == "__main__":
    main()
