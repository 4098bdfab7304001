#!/usr/bin/env python3
"""Checks of make pnr: python3 syn/pnr_check.py WORK UNIT...

Reads the timing logs of syn/sta_layout.tcl after clock tree synthesis and
after routing, and the detailed router's log and violation report, of every
unit. Exits non-zero when a figure is missing or cannot be parsed, when a net
is unrouted, when the router leaves a violation, or when setup or hold slack is
negative at either corner.
"""

import re
import sys
from pathlib import Path

STAGES = ("cts", "final")
SCENES = ("WC", "BC")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    return path.read_text(errors="replace")


def figure(text, pattern, path, convert=float):
    found = re.findall(pattern, text, re.M)
    if not found:
        raise Missing(f"{path}: no line matching {pattern!r}")
    try:
        return convert(found[-1])
    except ValueError as error:
        raise Missing(f"{path}: {error}")


def parse_unit(work, unit):
    base = Path("asap7") / "bancroft" / unit
    result = {}
    for stage in STAGES:
        path = work / "logs" / base / f"sta_{stage}.log"
        text = read(path)
        for scene in SCENES:
            for check in ("setup", "hold"):
                result[(stage, scene, check)] = figure(
                    text, rf"^bnc_{check}_slack {stage} {scene} (\S+)", path)
                result[(stage, scene, check + "_tns")] = figure(
                    text, rf"^bnc_{check}_tns {stage} {scene} (\S+)", path)
        for name in ("cells", "macros"):
            result[(stage, name)] = figure(text, rf"^bnc_{name} {stage} (\d+)", path, int)
        for name in ("area", "core_area", "utilization"):
            result[(stage, name)] = figure(text, rf"^bnc_{name} {stage} (\S+)", path)
    path = work / "logs" / base / "sta_final.log"
    result["unrouted"] = figure(read(path), r"^bnc_unrouted final (\d+)", path, int)

    # the router prints its count after every iteration, and the last one stands
    path = work / "logs" / base / "5_2_route.log"
    text = read(path)
    if "Complete detail routing" not in text:
        raise Missing(f"{path}: detailed routing did not complete")
    result["drc"] = figure(text, r"Number of violations = (\d+)", path, int)
    report = work / "reports" / base / "5_route_drc.rpt"
    if report.is_file():
        listed = len(re.findall(r"^\s*violation type", report.read_text(errors="replace"), re.M))
        if listed != result["drc"]:
            raise Missing(f"{report}: {listed} violations listed, the log reports {result['drc']}")
    return result


def main():
    work = Path(sys.argv[1])
    units = sys.argv[2:]
    failures = []
    rows = []
    for unit in units:
        try:
            result = parse_unit(work, unit)
        except Missing as error:
            failures.append(f"{unit}: {error}")
            continue
        rows.append((unit, result))
        if result["unrouted"]:
            failures.append(f"{unit}: {result['unrouted']} nets unrouted")
        if result["drc"]:
            failures.append(f"{unit}: {result['drc']} router violations")
        for stage in STAGES:
            for scene in SCENES:
                for check in ("setup", "hold"):
                    slack = result[(stage, scene, check)]
                    if slack < 0:
                        failures.append(f"{unit}: {check} slack {slack:.1f} ps at {scene} after {stage}")

    print(f"{'Unit':<20} {'Cells':>8} {'Macros':>6} {'Area um^2':>10} {'Util %':>6} "
          f"{'Stage':>5} {'Setup WC':>9} {'Setup BC':>9} {'Hold WC':>8} {'Hold BC':>8} "
          f"{'Unrouted':>8} {'DRC':>4}")
    for unit, result in rows:
        for stage in STAGES:
            print(f"{unit:<20} {result[(stage, 'cells')]:>8} {result[(stage, 'macros')]:>6} "
                  f"{result[(stage, 'area')]:>10.0f} {result[(stage, 'utilization')]:>6.1f} "
                  f"{stage:>5} {result[(stage, 'WC', 'setup')]:>9.1f} "
                  f"{result[(stage, 'BC', 'setup')]:>9.1f} {result[(stage, 'WC', 'hold')]:>8.1f} "
                  f"{result[(stage, 'BC', 'hold')]:>8.1f} {result['unrouted']:>8} {result['drc']:>4}")

    for failure in failures:
        print(f"FAIL {failure}")
    if failures or not rows:
        sys.exit(1)


if __name__ == "__main__":
    main()
