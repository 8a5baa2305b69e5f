#!/usr/bin/env python3
"""Coverage report of the RTL and the testbench cover points"""

import argparse
import glob
import os
import re
import sys

USER_KEY = re.compile(r"^C '(.*)' (\d+)$")


def fail(message):
    print(f"[coverage] ERROR: {message}")
    sys.exit(1)


def read_info(path):
    """Line and branch counts per source file of an lcov file"""
    files = {}
    current = None
    with open(path) as info:
        for number, text in enumerate(info, 1):
            text = text.rstrip("\n")
            kind, _, value = text.partition(":")
            if text == "end_of_record":
                current = None
            elif kind in ("TN", "BRF", "BRH", "LF", "LH", "FNF", "FNH"):
                pass
            elif kind == "SF":
                current = files.setdefault(value, {"lines": {}, "branches": {}})
            elif kind == "DA" and current is not None:
                line, count = value.split(",")[:2]
                lines = current["lines"]
                lines[int(line)] = lines.get(int(line), 0) + int(count)
            elif kind == "BRDA" and current is not None:
                line, block, branch, count = value.split(",")
                key = (int(line), block, branch)
                hits = 0 if count == "-" else int(count)
                current["branches"][key] = current["branches"].get(key, 0) + hits
            else:
                fail(f"{path}:{number}: unparsed line: {text}")
    return files


def point_name(fields, labels):
    """Label of a cover property from its source line, else the name in the data"""
    path = fields.get("f", "")
    if path not in labels:
        labels[path] = {}
        if os.path.isfile(path):
            with open(path) as source:
                for number, text in enumerate(source, 1):
                    match = re.search(r"(\w+)\s*:\s*cover\s+property", text)
                    if match:
                        labels[path][number] = match.group(1)
    return labels[path].get(int(fields.get("l", "0")), fields.get("o", ""))


def read_user_points(folder):
    """Cover point counts of the testbench per run"""
    runs = {}
    labels = {}
    paths = sorted(glob.glob(os.path.join(folder, "*.dat")))
    if not paths:
        fail(f"no coverage data in {folder}")
    for path in paths:
        run = os.path.basename(path)[: -len(".dat")]
        counts = runs.setdefault(run, {})
        with open(path) as data:
            for number, text in enumerate(data, 1):
                text = text.rstrip("\n")
                if text.startswith("#") or not text:
                    continue
                match = USER_KEY.match(text)
                if not match:
                    fail(f"{path}:{number}: unparsed line")
                fields = dict(
                    item.split("\x02", 1) for item in match.group(1).split("\x01") if item
                )
                if fields.get("t") != "user" or not fields.get("f", "").startswith("dv/tb/"):
                    continue
                name = point_name(fields, labels)
                counts[name] = counts.get(name, 0) + int(match.group(2))
    return runs


def read_exclusions(path, sources):
    """Excluded lines: FILE:LINE "TEXT" REASON, checked against the source"""
    excluded = {}
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r'^(\S+):(\d+)\s+"([^"]+)"\s+(\S.*)$', text)
            if not match:
                fail(f"{path}:{number}: expected FILE:LINE \"TEXT\" REASON")
            name, line, fragment, _ = match.groups()
            line = int(line)
            source = sources.get(name)
            if source is None or line > len(source) or fragment not in source[line - 1]:
                fail(f"{path}:{number}: {name} line {line} does not hold \"{fragment}\"")
            excluded.setdefault(name, set()).add(line)
    return excluded


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def cell(hit, total):
    if not total:
        return f"{'-':>13} {'-':>6}"
    return f"{f'{hit}/{total}':>13} {percent(hit, total):6.1f}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--enforce", type=int, default=1)
    parser.add_argument("--report", required=True)
    args = parser.parse_args()

    # Read the data
    for path in (args.info, args.exclusions, args.cover_points):
        if not os.path.isfile(path):
            fail(f"{path} missing")
    info = read_info(args.info)
    units = sorted(glob.glob("rtl/*.sv"))
    sources = {}
    for name in units + sorted(glob.glob("rtl/*.svh")):
        with open(name) as source:
            sources[name] = source.read().split("\n")
    excluded = read_exclusions(args.exclusions, sources)
    runs = read_user_points(args.data)

    out = []
    status = 0

    # Count lines and branches per unit
    rows = []
    missed = {}
    total = [0, 0, 0, 0]
    for name in units:
        record = info.get(name, {"lines": {}, "branches": {}})
        skip = excluded.get(name, set())
        lines = {line: count for line, count in record["lines"].items() if line not in skip}
        branches = {key: count for key, count in record["branches"].items() if key[0] not in skip}
        line_hit = sum(1 for count in lines.values() if count)
        branch_hit = sum(1 for count in branches.values() if count)
        rows.append((name, line_hit, len(lines), branch_hit, len(branches), len(skip)))
        total[0] += line_hit
        total[1] += len(lines)
        total[2] += branch_hit
        total[3] += len(branches)
        unhit = sorted(
            {line for line, count in lines.items() if not count}
            | {key[0] for key, count in branches.items() if not count}
        )
        if unhit:
            missed[name] = unhit
    for name in info:
        if name.startswith("rtl/") and name not in units and name.endswith(".sv"):
            fail(f"coverage data names {name}, which is not in rtl/")

    # Unit table
    out.append("Line and branch coverage of the RTL (excluded lines left out)")
    out.append("")
    header = f"{'Unit':28} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6} {'Excl':>5}"
    out.append(header)
    out.append("-" * len(header))
    below = []
    for name, line_hit, line_total, branch_hit, branch_total, skipped in rows:
        line_pct = percent(line_hit, line_total)
        branch_pct = percent(branch_hit, branch_total)
        mark = ""
        if line_pct < args.min or branch_pct < args.min:
            mark = "  below"
            below.append(name)
        out.append(
            f"{os.path.basename(name):28} {cell(line_hit, line_total)} "
            f"{cell(branch_hit, branch_total)} {skipped:>5}{mark}"
        )
    out.append("-" * len(header))
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    out.append(f"{'Total':28} {cell(total[0], total[1])} {cell(total[2], total[3])}")
    out.append("")
    if below:
        out.append(f"Units below {args.min:g}%: " + ", ".join(os.path.basename(n) for n in below))
    else:
        out.append(f"No unit is below {args.min:g}%")
    out.append("")

    # Cover points of the testbench
    named = {}
    with open(args.cover_points) as table:
        for number, text in enumerate(table, 1):
            text = text.split("#", 1)[0].strip()
            if not text:
                continue
            fields = text.split()
            if len(fields) != 2:
                fail(f"{args.cover_points}:{number}: expected NAME TEST")
            named[fields[0]] = fields[1]
    points = sorted({name for counts in runs.values() for name in counts} | set(named))
    out.append("Cover points of the testbench")
    out.append("")
    header = f"{'Cover point':32} {'Count':>9} {'Tests':>6}  {'Named test (count)'}"
    out.append(header)
    out.append("-" * len(header))
    unmet = []
    for point in points:
        count = sum(counts.get(point, 0) for counts in runs.values())
        tests = sum(1 for counts in runs.values() if counts.get(point, 0))
        test = named.get(point)
        test_count = runs.get(f"top_{test}", {}).get(point, 0) if test else 0
        verdict = ""
        if not any(point in counts for counts in runs.values()):
            verdict = "  NOT IN DATA"
        elif test is None:
            verdict = "  NO NAMED TEST"
        elif count == 0:
            verdict = "  NEVER REACHED"
        elif test_count == 0:
            verdict = "  NOT REACHED BY ITS TEST"
        if verdict:
            unmet.append(point)
        out.append(f"{point:32} {count:>9} {tests:>6}  {test or '-'} ({test_count}){verdict}")
    out.append("")

    # Lines not hit
    printed = len(out)
    out.append("Lines with a line or branch not hit")
    for name in units:
        if name not in missed:
            continue
        out.append("")
        out.append(f"{name}:")
        for line in missed[name]:
            out.append(f"  {line:5}: {sources[name][line - 1].strip()}")
    out.append("")

    # Verdict
    verdict_start = len(out)
    met = line_pct >= args.min and branch_pct >= args.min
    verdict = "MET" if met else "NOT MET"
    out.append(
        f"Coverage target {verdict}: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, "
        f"target {args.min:g}% each"
    )
    if not total[1] or not total[3]:
        fail("no line or branch of the RTL in the coverage data")
    if not met:
        if args.enforce:
            status = 1
        else:
            out.append("The target is not enforced in this run (COVERAGE_ENFORCE=0)")
    if not points:
        out.append("Cover points FAILED: none in the coverage data")
        status = 1
    elif unmet:
        out.append(f"Cover points FAILED: {', '.join(unmet)}")
        status = 1
    else:
        out.append(f"Cover points: all {len(points)} reached by their tests")

    with open(args.report, "w") as report:
        report.write("\n".join(out) + "\n")
    print("\n".join(out[:printed]))
    print(f"Lines not hit are listed in {args.report}")
    print("\n".join(out[verdict_start:]))
    return status


if __name__ == "__main__":
    sys.exit(main())
