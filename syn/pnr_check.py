#!/usr/bin/env python3
"""Checks of make pnr: python3 syn/pnr_check.py WORK UNIT...

Reads the timing logs of syn/sta_layout.tcl after clock tree synthesis and
after routing, the detailed router's log and violation report, and the run
time and memory of every flow step, of every unit. Exits non-zero when a
figure is missing or cannot be parsed, when a net is unrouted, when the router
leaves a violation, or when setup or hold slack is negative at either corner.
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


def parse_stage(work, unit, stage):
    path = work / "logs" / "asap7" / "bancroft" / unit / f"sta_{stage}.log"
    text = read(path)
    result = {}
    for scene in SCENES:
        for check in ("setup", "hold"):
            result[(scene, check)] = figure(
                text, rf"^bnc_{check}_slack {stage} {scene} (\S+)", path)
            result[(scene, check + "_tns")] = figure(
                text, rf"^bnc_{check}_tns {stage} {scene} (\S+)", path)
    for name in ("cells", "macros"):
        result[name] = figure(text, rf"^bnc_{name} {stage} (\d+)", path, int)
    for name in ("area", "core_area", "utilization"):
        result[name] = figure(text, rf"^bnc_{name} {stage} (\S+)", path)
    if stage == "final":
        result["unrouted"] = figure(text, r"^bnc_unrouted final (\d+)", path, int)
    return result


def parse_route(work, unit):
    base = Path("asap7") / "bancroft" / unit

    # the router prints its count after every iteration, and the last one stands
    path = work / "logs" / base / "5_2_route.log"
    text = read(path)
    if "Complete detail routing" not in text:
        raise Missing(f"{path}: detailed routing did not complete")
    drc = figure(text, r"Number of violations = (\d+)", path, int)
    report = work / "reports" / base / "5_route_drc.rpt"
    if report.is_file():
        listed = len(re.findall(r"^\s*violation type", report.read_text(errors="replace"), re.M))
        if listed != drc:
            raise Missing(f"{report}: {listed} violations listed, the log reports {drc}")
    return drc


def parse_steps(work, unit):
    # the flow's steps are the numbered logs, and each ends with its time and memory
    folder = work / "logs" / "asap7" / "bancroft" / unit
    steps = sorted(folder.glob("[0-9]*.log"))
    if not steps:
        raise Missing(f"{folder}: no flow step logs")
    seconds = 0.0
    peak = (0, None)
    last = None
    for path in steps:
        text = path.read_text(errors="replace")
        elapsed = re.findall(r"Elapsed time: ([\d:.]+)\[h:\]min:sec", text)
        memory = re.findall(r"Peak memory: (\d+)KB", text)
        if not elapsed or not memory:
            # the flow names the log of a running step *.tmp.log
            return last, path.stem.removesuffix(".tmp"), seconds, peak
        for value in elapsed:
            total = 0.0
            for part in value.split(":"):
                total = total * 60 + float(part)
            seconds += total
        for value in memory:
            if int(value) > peak[0]:
                peak = (int(value), path.stem)
        # a step that was killed or failed still prints its time and memory
        if re.search(r"^Command (terminated by signal|exited with non-zero status)", text, re.M):
            return last, path.stem, seconds, peak
        last = path.stem
    return last, None, seconds, peak


def main():
    work = Path(sys.argv[1])
    units = sys.argv[2:]
    failures = []
    rows = []
    runs = []
    for unit in units:
        try:
            run = parse_steps(work, unit)
            runs.append((unit, *run))
            if run[1]:
                failures.append(f"{unit}: step {run[1]} did not finish")
        except Missing as error:
            failures.append(f"{unit}: {error}")

        # a stage that was reached is printed even when a later one is missing
        drc = None
        try:
            drc = parse_route(work, unit)
        except Missing as error:
            failures.append(f"{unit}: {error}")
        for stage in STAGES:
            try:
                result = parse_stage(work, unit, stage)
            except Missing as error:
                failures.append(f"{unit}: {error}")
                continue
            rows.append((unit, stage, result, drc))
            if result.get("unrouted"):
                failures.append(f"{unit}: {result['unrouted']} nets unrouted")
            for scene in SCENES:
                for check in ("setup", "hold"):
                    slack = result[(scene, check)]
                    if slack < 0:
                        failures.append(f"{unit}: {check} slack {slack:.1f} ps at {scene} after {stage}")
        if drc:
            failures.append(f"{unit}: {drc} router violations")

    print(f"{'Unit':<20} {'Cells':>8} {'Macros':>6} {'Area um^2':>10} {'Util %':>6} "
          f"{'Stage':>5} {'Setup WC':>9} {'Setup BC':>9} {'Hold WC':>8} {'Hold BC':>8} "
          f"{'Unrouted':>8} {'DRC':>4}")
    for unit, stage, result, drc in rows:
        unrouted = result.get("unrouted", "-")
        print(f"{unit:<20} {result['cells']:>8} {result['macros']:>6} "
              f"{result['area']:>10.0f} {result['utilization']:>6.1f} "
              f"{stage:>5} {result[('WC', 'setup')]:>9.1f} "
              f"{result[('BC', 'setup')]:>9.1f} {result[('WC', 'hold')]:>8.1f} "
              f"{result[('BC', 'hold')]:>8.1f} {unrouted:>8} {'-' if drc is None else drc:>4}")

    print()
    print(f"{'Unit':<20} {'Last step finished':<24} {'Wall time':>9} {'Peak GB':>7} Peak step")
    for unit, last, stopped, seconds, (memory, step) in runs:
        minutes = round(seconds / 60)
        print(f"{unit:<20} {last or '-':<24} {minutes // 60:>3}:{minutes % 60:02d} h "
              f"{memory / 1e6:>7.1f} {step or '-'}")

    for failure in failures:
        print(f"FAIL {failure}")
    if failures or not units or len(rows) != len(units) * len(STAGES):
        sys.exit(1)


if __name__ == "__main__":
    main()
