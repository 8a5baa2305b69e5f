#!/usr/bin/env python3
# Unit layout check

import json
import re
import sys
from pathlib import Path


def fail(unit, reason):
    print(f"pnr-check: {unit}: FAIL: {reason}")
    sys.exit(1)


def main():
    if len(sys.argv) != 3:
        print("usage: pnr_check.py <run folder> <unit>")
        sys.exit(2)
    run = Path(sys.argv[1])
    unit = sys.argv[2]
    logs = run / "logs" / "asap7" / unit / "base"
    reports = run / "reports" / "asap7" / unit / "base"

    # Read the reports
    files = {
        "corners": reports / "6_corners.rpt",
        "synth": reports / "synth_stat.txt",
        "route": logs / "5_2_route.json",
        "finish": logs / "6_report.json",
    }
    for name, path in files.items():
        if not path.is_file():
            fail(unit, f"missing report {path}")

    # Take the synthesized cell count
    cells = None
    for line in files["synth"].read_text().splitlines():
        match = re.match(r"\s*(\d+)\s+[\d.]+(?:[eE][+-]?\d+)?\s+cells$", line)
        if match:
            cells = int(match.group(1))
            break
    if cells is None:
        fail(unit, "no cell count in synth_stat.txt")

    # Take the routing and final figures
    try:
        route = json.loads(files["route"].read_text())
        finish = json.loads(files["finish"].read_text())
        drc = int(route["detailedroute__route__drc_errors"])
        area = float(finish["finish__design__instance__area"])
    except (ValueError, KeyError) as error:
        fail(unit, f"unreadable metric: {error}")

    # Take the slack of every corner and check, and the unrouted nets
    slack = {}
    untimed = []
    nets = None
    checks = ("setup", "hold", "recovery", "removal")
    corner_line = re.compile(r"corner (WC|BC) (setup|hold|recovery|removal): worst slack (-?[\d.]+) ps, "
                             r"from (\S+) to (\S+)$")
    no_path_line = re.compile(r"corner (WC|BC) (setup|hold|recovery|removal): no path$")
    nets_line = re.compile(r"nets: (\d+) signal nets, (\d+) unrouted$")
    for line in files["corners"].read_text().splitlines():
        match = corner_line.match(line)
        if match:
            slack[(match.group(1), match.group(2))] = (float(match.group(3)), match.group(4),
                                                       match.group(5))
            continue
        match = no_path_line.match(line)
        if match:
            untimed.append((match.group(1), match.group(2)))
            continue
        match = nets_line.match(line)
        if match:
            nets = (int(match.group(1)), int(match.group(2)))
            continue
        fail(unit, f"unparsed line in 6_corners.rpt: {line}")
    for corner, check in untimed:
        fail(unit, f"no {check} path at {corner}, so the check could not be made")
    for corner in ("WC", "BC"):
        for check in checks:
            if (corner, check) not in slack:
                fail(unit, f"no {check} slack at {corner}")
    if nets is None:
        fail(unit, "no net count in 6_corners.rpt")

    # Sum the run time and take the peak memory of the flow steps
    seconds = 0.0
    peak_kb = 0
    step_line = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\. .*"
                           r"Peak memory: (\d+)KB\.$")
    steps = 0
    for log in sorted(logs.glob("*.log")):
        for line in log.read_text(errors="replace").splitlines():
            if not line.startswith("Elapsed time:"):
                continue
            match = step_line.match(line)
            if not match:
                fail(unit, f"unparsed line in {log.name}: {line}")
            hours = int(match.group(1) or 0)
            seconds += hours * 3600 + int(match.group(2)) * 60 + float(match.group(3))
            peak_kb = max(peak_kb, int(match.group(4)))
            steps += 1
    if steps == 0:
        fail(unit, "no step times in the flow logs")
    minutes = round(seconds / 60)

    # Write the row of the layout table
    figures = [unit, str(cells), f"{area:.0f}"]
    figures += [f"{slack[(corner, check)][0]:.0f}" for corner in ("WC", "BC")
                for check in checks]
    figures += [str(drc), str(nets[1]), str(minutes), str(round(peak_kb / 1048576, 1))]
    (run / "row.txt").write_text("|".join(figures) + "\n")
    print("pnr-check: unit|cells|area um^2|WC setup|WC hold|WC recovery|WC removal|BC setup|BC hold|"
          "BC recovery|BC removal|DRC|unrouted|minutes|peak GB")
    print("pnr-check: " + "|".join(figures))

    # Judge the layout
    misses = []
    for (corner, check), (value, start, end) in sorted(slack.items()):
        if value < 0:
            misses.append(f"{check} slack {value:.0f} ps at {corner}, from {start} to {end}")
    if drc != 0:
        misses.append(f"{drc} router DRC violations")
    if nets[1] != 0:
        misses.append(f"{nets[1]} unrouted nets")
    if nets[0] == 0:
        misses.append("no signal nets found")
    if misses:
        for miss in misses:
            print(f"pnr-check: {unit}: MISS: {miss}")
        sys.exit(1)
    print(f"pnr-check: {unit}: PASS")


if __name__ == "__main__":
    main()
