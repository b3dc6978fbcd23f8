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


SUMMARY_LINES = [
    ("stage", re.compile(r"^stage (cts|finish)$")),
    ("cells", re.compile(r"^cells (\d+)$")),
    ("macros", re.compile(r"^macros (\d+)$")),
    ("unrouted", re.compile(r"^unrouted (\d+)$")),
    ("slack", re.compile(r"^(WC|BC) (setup|hold) wns (-?[\d.]+) tns (-?[\d.]+) endpoints (\d+)$")),
    ("internal", re.compile(r"^WC setup internal wns (-?[\d.]+)$")),
    ("path", re.compile(r"^path (WC|BC) (setup|hold) (-?[\d.]+) (\S+) (\S+)$")),
]

# steps of a run that reached its last stage, each with its log and its result
FLOW_STEPS = {
    "cts": [
        ("1_2_yosys", "1_2_yosys.v"), ("2_1_floorplan", "2_1_floorplan.odb"),
        ("3_3_place_gp", "3_3_place_gp.odb"), ("3_5_place_dp", "3_5_place_dp.odb"),
        ("4_1_cts", "4_1_cts.odb"),
    ],
}
FLOW_STEPS["finish"] = FLOW_STEPS["cts"] + [
    ("5_1_grt", "5_1_grt.odb"), ("5_2_route", "5_2_route.odb"), ("5_3_fillcell", "5_3_fillcell.odb"),
    ("6_report", "6_final.odb"),
]


def summary(path):
    values = {"paths": []}
    for number, line in enumerate(read(path).splitlines(), 1):
        if not line.strip():
            continue
        for key, pattern in SUMMARY_LINES:
            match = pattern.match(line)
            if match:
                break
        else:
            raise Missing(f"unparsed line {number} of {path.name}: {line}")
        if key == "stage":
            values["stage"] = match.group(1)
        elif key in ("cells", "macros", "unrouted"):
            values[key] = int(match.group(1))
        elif key == "slack":
            values[match.group(1), match.group(2)] = (float(match.group(3)), float(match.group(4)))
        elif key == "internal":
            values["internal"] = float(match.group(1))
        else:
            values["paths"].append(match.groups())
    for key, name in [
        ("stage", "stage"), ("cells", "cells"), ("macros", "macros"), ("unrouted", "unrouted"),
        ("internal", "register to register slack"),
    ] + [((corner, check), f"{corner} {check} slack") for corner, check in CHECKS]:
        if key not in values:
            raise Missing(f"no {name} in {path.name}")
    return values


def finished(log_dir, result_dir, stage):
    for stem, result in FLOW_STEPS[stage]:
        text = read(log_dir / f"{stem}.log")
        if not re.search(r"^Elapsed time: .*Peak memory: \d+KB", text, re.M):
            raise Missing(f"{stem}.log has no elapsed time, the step did not finish")
        if re.search(r"^Command (exited with non-zero status|terminated by signal)", text, re.M):
            raise Missing(f"{stem} exited with an error")
        if not (result_dir / result).is_file():
            raise Missing(f"no {result}, the run did not finish")
    read(log_dir / "7_pnr_summary.log")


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
    finished(logs, work / "results" / "asap7" / unit / size, values["stage"])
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
