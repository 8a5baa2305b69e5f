#!/usr/bin/env python3
"""Coverage report of the RTL and the testbench cover points of the engine and the LSU"""

import glob
import os
import re
import shutil
import subprocess
import sys

OUT = "build/coverage"
DATA = os.environ.get("YSMT_COVERAGE_DATA", os.path.abspath(f"{OUT}/data"))

# Blocks: title, RTL folder, data file prefixes of the suites, folder of the cover
# properties, prefix of the runs that name cover points, cover points, known failures
BLOCKS = (
    ("engine", "rtl", ("unit", "top"), "dv/tb/", "top", "dv/coverage/cover_points.txt",
     "dv/tests/known_failures.list"),
    ("LSU", "rtl/lsu", ("lsu",), "dv/lsu/", "lsu", "dv/lsu/cover_points.txt", "dv/lsu/known_failures.list"),
)


class ReportError(Exception):
    pass


def fail(message):
    raise ReportError(message)


def read_lines(path):
    if not os.path.isfile(path):
        fail(f"{path} missing")
    with open(path, encoding="utf-8") as source:
        return source.read().rstrip("\n").split("\n")


def rows(path, pattern, form):
    """Match every line of a table that is not blank or a comment, or fail"""
    for number, text in enumerate(read_lines(path), 1):
        if text.strip() and not text.strip().startswith("#"):
            yield re.match(pattern, text.strip()) or fail(f"{path}:{number}: expected {form}")


def merge(paths):
    """Merge the data into merged.dat, the lcov file merged.info and annotated sources"""
    print(f"[coverage] merging {len(paths)} coverage data files")
    shutil.rmtree(f"{OUT}/annotated", ignore_errors=True)
    with open(f"{OUT}/merge.log", "w", encoding="utf-8") as log:
        for arguments in (["--write", f"{OUT}/merged.dat"] + paths,
                          ["--write-info", f"{OUT}/merged.info", f"{OUT}/merged.dat"],
                          ["--annotate", f"{OUT}/annotated", "--annotate-min", "1", f"{OUT}/merged.dat"]):
            try:
                subprocess.run(["verilator_coverage"] + arguments, stdout=log, stderr=log, check=True)
            except (OSError, subprocess.CalledProcessError) as error:
                fail(f"merging failed ({error}), see {OUT}/merge.log")


def read_info(path):
    """Line and branch counts per source file of an lcov file"""
    files, current = {}, None
    for number, text in enumerate(read_lines(path), 1):
        kind, _, value = text.partition(":")
        fields = value.split(",")
        if kind == "SF":
            current = files.setdefault(value, ({}, {}))
        elif kind == "DA" and current:
            current[0][int(fields[0])] = current[0].get(int(fields[0]), 0) + int(fields[1])
        elif kind == "BRDA" and current:
            key = (int(fields[0]), fields[1], fields[2])
            current[1][key] = current[1].get(key, 0) + (0 if fields[3] == "-" else int(fields[3]))
        elif kind == "end_of_record":
            current = None
        elif kind not in ("TN", "BRF", "BRH", "LF", "LH", "FNF", "FNH"):
            fail(f"{path}:{number}: unparsed line: {text}")
    return files


def read_user_points(paths, folder):
    """Cover point counts of each run, named by the labels of the cover properties in folder"""
    runs, labels = {}, {}
    for path in paths:
        counts = runs.setdefault(os.path.basename(path)[:-4], {})
        for match in rows(path, r"^C '(.*)' (\d+)$", "a coverage point"):
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            source = fields.get("f", "")
            if fields.get("t") != "user" or not source.startswith(folder):
                continue
            if source not in labels:
                found = [re.search(r"(\w+)\s*:\s*cover\s+property", line) for line in read_lines(source)]
                labels[source] = {line: label.group(1) for line, label in enumerate(found, 1) if label}
            name = labels[source].get(int(fields.get("l", "0")), fields.get("o", ""))
            counts[name] = counts.get(name, 0) + int(match.group(2))
    return runs


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def table_cells(counts):
    """Lines and branches hit, of all, and in percent, or dashes where there are none"""
    return " ".join(f"{f'{hit}/{total}':>13} {percent(hit, total):6.1f}" if total else f"{'-':>13} {'-':>6}"
                    for hit, total in (counts[:2], counts[2:]))


def report_block(block, paths, info, sources, excluded, target, enforce):
    """Tables, lines not hit and verdict lines of one block, and whether it fails"""
    title, folder, suites, points_folder, prefix, points_file, known_file = block
    for suite in suites:
        if not any(os.path.basename(path).startswith(f"{suite}_") for path in paths):
            fail(f"no coverage data of the {suite} tests in {DATA}")
    runs = read_user_points(paths, points_folder)
    units = sorted(glob.glob(f"{folder}/*.sv"))

    # Count the lines and branches of every unit
    out = [f"Line and branch coverage of the {title} RTL in {folder}/ (excluded lines left out)", "",
           f"{'Unit':28} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6} {'Excl':>5}"]
    missed, below, total = [], [], [0, 0, 0, 0]
    for name in units:
        skip = excluded.get(name, set())
        lines, branches = info.get(name, ({}, {}))
        lines = {line: count for line, count in lines.items() if line not in skip}
        branches = {key: count for key, count in branches.items() if key[0] not in skip}
        counts = [sum(map(bool, lines.values())), len(lines), sum(map(bool, branches.values())), len(branches)]
        total = [a + b for a, b in zip(total, counts)]
        low = min(percent(*counts[:2]), percent(*counts[2:])) < target
        below += [os.path.basename(name)] if low else []
        out.append(f"{os.path.basename(name):28} {table_cells(counts)} {len(skip):>5}{'  below' if low else ''}")
        unhit = {line for line, count in lines.items() if not count}
        unhit |= {key[0] for key, count in branches.items() if not count}
        missed += [f"{name}:{line}: {sources[name][line - 1].strip()}" for line in sorted(unhit)]
    if not total[1] or not total[3]:
        fail(f"no line or branch of the {title} RTL in the coverage data")
    out += [f"{'Total':28} {table_cells(total)}", "", f"Units below {target:g}%: {', '.join(below) or 'none'}", ""]

    # Check each cover point in its named test
    table = rows(points_file, r"^(\w+)\s+(\w+)\s*(?:#.*)?$", "NAME TEST")
    named = dict(match.groups() for match in table)
    known = {match.group(1) for match in rows(known_file, r'^(\w+)\s+"([^"]+)"\s+\S.*$', 'NAME "VERDICT" REASON')
             if "cover point" in match.group(2)}
    points = sorted({name for counts in runs.values() for name in counts} | set(named))
    out += [f"Cover points of the {title} testbench", "",
            f"{'Cover point':32} {'Count':>9} {'Tests':>6}  Named test (count)"]
    unmet, listed = [], []
    for point in points:
        hits = [counts[point] for counts in runs.values() if point in counts]
        test = named.get(point)
        test_count = runs.get(f"{prefix}_{test}", {}).get(point, 0)
        verdict = ("NOT IN DATA" if not hits else "NO NAMED TEST" if not test else "NEVER REACHED" if not any(hits)
                   else "NO DATA OF ITS TEST" if f"{prefix}_{test}" not in runs
                   else "NOT REACHED BY ITS TEST" if not test_count else "")
        # Report a point whose named test is listed as failing on a cover point, without failing on it
        if verdict and test in known:
            verdict += ", NAMED TEST IS A KNOWN FAILURE"
            listed.append(point)
        elif verdict:
            unmet.append(point)
        out.append(f"{point:32} {sum(hits):>9} {sum(map(bool, hits)):>6}  {test or '-'} ({test_count})  "
                   f"{verdict}".rstrip())
    out.append("")
    missed = ["", f"Lines of the {title} RTL with a line or branch not hit"] + missed + [""]

    # Give the verdict
    line_pct, branch_pct = percent(*total[:2]), percent(*total[2:])
    met = line_pct >= target and branch_pct >= target
    verdict = [f"Coverage target of the {title} {'MET' if met else 'NOT MET'}: lines {line_pct:.1f}%, "
               f"branches {branch_pct:.1f}%, target {target:g}% each"]
    if not met and not enforce:
        verdict.append("The target is not enforced in this run (COVERAGE_ENFORCE=0)")
    if listed:
        verdict.append(f"Cover points of the {title} not reached by named tests that are listed known failures: "
                       f"{', '.join(listed)}")
    if unmet or not points:
        verdict.append(f"Cover points of the {title} FAILED: {', '.join(unmet) or 'none in the coverage data'}")
    else:
        verdict.append(f"Cover points of the {title}: {len(points) - len(listed)} of {len(points)} reached by "
                       "their tests")
    return out, missed, verdict, (not met and enforce) or bool(unmet) or not points


def main():
    target = float(os.environ.get("COVERAGE_MIN", "90"))
    enforce = os.environ.get("COVERAGE_ENFORCE", "1") != "0"
    paths = sorted(glob.glob(f"{DATA}/*.dat"))
    if not paths:
        fail(f"no coverage data in {DATA}")
    os.makedirs(OUT, exist_ok=True)
    merge(paths)
    info = read_info(f"{OUT}/merged.info")
    units = {name for block in BLOCKS for name in glob.glob(f"{block[1]}/*.sv")}
    headers = {name for block in BLOCKS for name in glob.glob(f"{block[1]}/*.svh")}
    sources = {name: read_lines(name) for name in sorted(units | headers)}
    for name in info:
        if name.startswith("rtl/") and name.endswith(".sv") and name not in units:
            fail(f"coverage data names {name}, which is in no RTL folder of the report")

    # Check every exclusion against the text on its line
    excluded = {}
    for match in rows("dv/coverage/exclusions.txt", r'^(\S+):(\d+)\s+"([^"]+)"\s+\S', 'FILE:LINE "TEXT" REASON'):
        name, line, fragment = match.group(1), int(match.group(2)), match.group(3)
        if line > len(sources.get(name, [])) or fragment not in sources[name][line - 1]:
            fail(f'dv/coverage/exclusions.txt: {name} line {line} does not hold "{fragment}"')
        excluded.setdefault(name, set()).add(line)

    # Report each block, and a block that cannot be measured as failed
    printed, missed, verdicts, status = [], [], [], 0
    for block in BLOCKS:
        try:
            out, unhit, verdict, failed = report_block(block, paths, info, sources, excluded, target, enforce)
        except ReportError as error:
            out, unhit, verdict, failed = [], [], [f"Coverage of the {block[0]} NOT MEASURED: {error}"], True
        printed += out
        missed += unhit
        verdicts += verdict
        status |= failed
    with open(f"{OUT}/report.txt", "w", encoding="utf-8") as report:
        report.write("\n".join(printed + missed + verdicts) + "\n")
    print("\n".join(printed + [f"Lines not hit are listed in {OUT}/report.txt", ""] + verdicts))
    return int(status)


if __name__ == "__main__":
    try:
        status = main()
    except ReportError as error:
        print(f"[coverage] ERROR: {error}")
        status = 1
    print(f"[coverage] report: {'FAIL' if status else 'PASS'}")
    sys.exit(status)
