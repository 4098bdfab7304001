#!/usr/bin/env python3
import argparse
import collections
import re
import sys

DECISION_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def read_points(path):
    points = collections.defaultdict(int)
    lines = {}
    top_seen = False
    for text in open(path, encoding="latin-1"):
        if not text.startswith("C '"):
            continue
        key, count = text[3:].rsplit("' ", 1)
        fields = dict(part.split("\x02", 1) for part in key.split("\x01") if "\x02" in part)
        name = fields["f"]
        top_seen |= fields.get("h", "").startswith("tb_top.")
        if not name.startswith("rtl/") and fields["t"] != "user":
            continue

        # one point per source location, whatever the parameters or the testbench
        point = (name, int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields.get("o", ""))
        points[point] += int(count)
        lines[point] = fields.get("S", fields["l"])
    return points, lines, top_seen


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


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("exclusions")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--gaps", type=int, default=25)
    args = parser.parse_args()

    points, spans, top_seen = read_points(args.data)
    status = 0
    if not top_seen:
        print("no coverage data from the top-level build")
        status = 1

    line_hits = collections.defaultdict(lambda: collections.defaultdict(lambda: True))
    branch = collections.defaultdict(lambda: [0, 0])
    expr = collections.defaultdict(lambda: [0, 0])
    covers = []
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
        if kind == "user":
            covers.append((name, line, comment, count))
        if count == 0 and kind in ("line", "branch"):
            missed[name].append(line)

    totals = [0, 0, 0, 0, 0, 0]
    print(f"{'file':44} {'lines':>15} {'branches':>15} {'expressions':>15}")
    for name in sorted(set(line_hits) | set(branch)):
        hit_lines = sum(line_hits[name].values())
        all_lines = len(line_hits[name])
        row = [hit_lines, all_lines, *branch[name], *expr[name]]
        totals = [a + b for a, b in zip(totals, row)]
        cells = [f"{row[i]:5}/{row[i + 1]:<5} {percent(row[i], row[i + 1]):3.0f}%" for i in (0, 2, 4)]
        print(f"{name:44} {' '.join(cells)}")
    cells = [f"{totals[i]:5}/{totals[i + 1]:<5} {percent(totals[i], totals[i + 1]):5.1f}%" for i in (0, 2, 4)]
    print(f"{'total':44} {' '.join(cells)}")

    print("\nlargest gaps (uncovered line and branch points per file)")
    for name, where in sorted(missed.items(), key=lambda item: -len(item[1]))[: args.gaps]:
        shown = ",".join(str(number) for number in sorted(set(where))[:12])
        print(f"  {len(where):5} {name}: lines {shown}")

    print("\ncover points")
    if not covers:
        print("  none found")
    for name, line, comment, count in sorted(covers):
        print(f"  {'hit ' if count else 'MISSED'} {count:8} {name}:{line} {comment}")
        status |= count == 0

    unexplained = check_reasons(args.exclusions)
    for number in unexplained:
        print(f"exclusion without a reason: {args.exclusions} line {number}")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    if line_total < args.min or branch_total < args.min:
        print(f"COVERAGE BELOW {args.min:.0f}%: lines {line_total:.1f}%, branches {branch_total:.1f}%")
        status = 1
    return 1 if status or unexplained else 0


if __name__ == "__main__":
    sys.exit(main())
