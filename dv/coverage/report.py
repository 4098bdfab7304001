#!/usr/bin/env python3
import argparse
import collections
import pathlib
import re
import subprocess
import sys

DECISION_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
PLAN = pathlib.Path(__file__).resolve().parents[2] / "doc" / "verification.rst"
PLAN_HEADING = "Cover points"


def read_points(path):
    points = collections.defaultdict(int)
    lines = {}
    covers = collections.defaultdict(int)
    top_seen = False
    for text in open(path, encoding="latin-1"):
        if not text.startswith("C '"):
            continue
        key, count = text[3:].rsplit("' ", 1)
        fields = dict(part.split("\x02", 1) for part in key.split("\x01") if "\x02" in part)
        name = fields["f"]
        top_seen |= fields.get("h", "").startswith("tb_top.")

        # cover properties by label, covergroup bins by group, coverpoint and bin
        if fields["t"] == "user":
            covers[fields.get("o", "")] += int(count)
            continue
        if fields["t"] == "covergroup":
            covers[fields.get("h", "")] += int(count)
            continue
        if not name.startswith("rtl/"):
            continue

        # one point per source location, whatever the parameters or the testbench
        point = (name, int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields.get("o", ""))
        points[point] += int(count)
        lines[point] = fields.get("S", fields["l"])
    return points, lines, covers, top_seen


def read_plan(path):
    # rows of the list-table under the cover-point heading: point, bins, event, sampled at, test
    text = open(path, encoding="utf-8").read().splitlines()
    rows = []
    inside = False
    cells = None
    for number, line in enumerate(text):
        if line.strip() == PLAN_HEADING and number + 1 < len(text) and set(text[number + 1].strip()) == {"~"}:
            inside = True
            continue
        if not inside:
            continue
        if number + 1 < len(text) and text[number + 1].strip() and set(text[number + 1].strip()) <= set("=-~^") \
                and len(text[number + 1].strip()) >= 3 and line.strip():
            break
        stripped = line.strip()
        if rows and stripped and not line[0].isspace():
            break
        if stripped.startswith("* - "):
            cells = [stripped[4:]]
            rows.append(cells)
        elif (stripped == "-" or stripped.startswith("- ")) and cells is not None:
            cells.append(stripped[2:])
        elif stripped and cells is not None and not stripped.startswith(".."):
            cells[-1] += " " + stripped
    expected = []
    for cells in rows[1:]:
        point = cells[0].strip("`")
        bins = re.findall(r"``([^`]+)``", cells[1]) if len(cells) > 1 else []
        test = cells[4] if len(cells) > 4 else ""
        if bins:
            expected.extend((f"{point}.{name}", test) for name in bins)
        else:
            expected.append((point, test))
    return expected


def expand(ranges):
    result = []
    for part in ranges.split(","):
        first, _, last = part.partition("-")
        result.extend(range(int(first), int(last or first) + 1))
    return result


def check_reasons(path):
    # every group of coverage_off lines must follow a comment that gives its reason
    missing = []
    reason = False
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if text.startswith("//"):
            reason = True
        elif not text:
            reason = False
        elif text.startswith("coverage_off") and not reason:
            missing.append(number)
    return missing


def merge(listing, data):
    # one line per test of the run: name, result, coverage file
    files = []
    status = 0
    tests = [line.split() for line in open(listing) if line.strip()]
    for name, result, path in tests:
        if pathlib.Path(path).is_file() and pathlib.Path(path).stat().st_size:
            files.append(path)
        elif result == "PASS":
            print(f"no coverage data from {name}, which passed")
            status = 1
        else:
            print(f"no coverage data from {name}, which failed, so its coverage is not counted")
    print(f"coverage data from {len(files)} of {len(tests)} tests")
    if not files:
        print(f"no coverage files listed in {listing}")
        return 1
    merged = subprocess.run(["verilator_coverage", "--write", data, *files])
    if merged.returncode:
        print("verilator_coverage could not merge the coverage files")
        return 1
    return status


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("exclusions")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--gaps", type=int, default=25)
    parser.add_argument("--plan", default=str(PLAN))
    parser.add_argument("--tests", help="tests of a run and their coverage files, merged into data first")
    args = parser.parse_args()

    status = 0
    if args.tests:
        if not pathlib.Path(args.tests).is_file():
            print(f"no list of tests in {args.tests}: make test has not run with COVERAGE=1")
            return 1
        status = merge(args.tests, args.data)
        if not pathlib.Path(args.data).is_file():
            return 1
    points, spans, cover_counts, top_seen = read_points(args.data)
    if not top_seen:
        print("no coverage data from the top-level build")
        status = 1

    line_hits = collections.defaultdict(lambda: collections.defaultdict(lambda: True))
    branch = collections.defaultdict(lambda: [0, 0])
    expr = collections.defaultdict(lambda: [0, 0])
    missed = collections.defaultdict(list)
    for point, count in points.items():
        name, line, _, kind, comment = point
        if kind == "line":
            for number in expand(spans[point]):
                line_hits[name][number] &= count > 0
        if kind == "branch" or (kind == "line" and comment in DECISION_ARMS):
            branch[name][0] += count > 0
            branch[name][1] += 1
        if kind == "expr":
            expr[name][0] += count > 0
            expr[name][1] += 1
        if count == 0 and kind in ("line", "branch"):
            missed[name].append(line)

    # expression points are there only when the builds were made with --coverage-expr
    columns = (0, 2, 4) if expr else (0, 2)
    totals = [0, 0, 0, 0, 0, 0]
    heading = f"{'file':44} {'lines':>15} {'branches':>15}"
    print(heading + (f" {'expressions':>15}" if expr else ""))
    for name in sorted(set(line_hits) | set(branch)):
        hit_lines = sum(line_hits[name].values())
        all_lines = len(line_hits[name])
        row = [hit_lines, all_lines, *branch[name], *expr[name]]
        totals = [a + b for a, b in zip(totals, row)]
        cells = [f"{row[i]:5}/{row[i + 1]:<5} {percent(row[i], row[i + 1]):3.0f}%" for i in columns]
        print(f"{name:44} {' '.join(cells)}")
    cells = [f"{totals[i]:5}/{totals[i + 1]:<5} {percent(totals[i], totals[i + 1]):5.1f}%" for i in columns]
    print(f"{'total':44} {' '.join(cells)}")

    print("\nlargest gaps (uncovered line and branch points per file)")
    for name, where in sorted(missed.items(), key=lambda item: -len(item[1]))[: args.gaps]:
        shown = ",".join(str(number) for number in sorted(set(where))[:12])
        print(f"  {len(where):5} {name}: lines {shown}")

    # every planned point must be in the data and hit, and every point in the data must be planned
    expected = read_plan(args.plan)
    print("\ncover points")
    if not expected:
        print("  no cover points found in the plan")
        status = 1
    hit = 0
    for name, test in expected:
        if name not in cover_counts:
            print(f"  MISSED {'-':>8} {name}, not in the data ({test})")
            status = 1
        elif cover_counts[name] == 0:
            print(f"  MISSED {0:8} {name} ({test})")
            status = 1
        else:
            print(f"  hit    {cover_counts[name]:8} {name}")
            hit += 1
    planned = {name for name, _ in expected}
    for name in sorted(set(cover_counts) - planned):
        print(f"  UNPLANNED {cover_counts[name]:5} {name}")
        status = 1
    print(f"  {hit} of {len(expected)} cover points hit")

    unexplained = check_reasons(args.exclusions)
    for number in unexplained:
        print(f"exclusion without a reason: {args.exclusions} line {number}")
    if totals[1] == 0 or totals[3] == 0:
        print("no line or branch points of the RTL in the data")
        status = 1
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    if line_total < args.min or branch_total < args.min:
        print(f"COVERAGE BELOW {args.min:.0f}%: lines {line_total:.1f}%, branches {branch_total:.1f}%")
        status = 1
    return 1 if status or unexplained else 0


if __name__ == "__main__":
    sys.exit(main())
