#!/usr/bin/env python3
"""Summary of the unit layouts of make pnr."""

import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.")
SLACK = re.compile(r"^slack (WC|BC) (setup|hold) (-?\d+(?:\.\d+)?)$")
COUNT = re.compile(r"^(nets|unrouted) (\d+)$")
CELLS = re.compile(r"^\s*(\d+)\s+\S+\s+cells$")
CHECKS = (("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold"))
LOGS = ("1_1_yosys_canonicalize", "1_2_yosys", "2_1_floorplan", "3_3_place_gp", "4_1_cts",
        "5_2_route", "6_report")


class Missing(Exception):
    pass


def design_of(unit_dir):
    designs = [path.name for path in (unit_dir / "logs" / PLATFORM).glob("*") if path.is_dir()]
    if len(designs) != 1:
        raise Missing(f"expected one design under {unit_dir}/logs/{PLATFORM}, found {designs}")
    return designs[0]


def metrics(path):
    if not path.is_file():
        raise Missing(f"missing {path}")
    return json.loads(path.read_text())


def metric(values, key, path):
    if key not in values:
        raise Missing(f"no {key} in {path}")
    return values[key]


def run_time(log_dir):
    for stem in LOGS:
        if not (log_dir / f"{stem}.log").is_file():
            raise Missing(f"missing {log_dir}/{stem}.log")
    seconds = 0.0
    for log in sorted(log_dir.glob("[1-6]_*.log")):
        if log.name.endswith(".tmp.log"):
            continue
        times = [ELAPSED.match(line) for line in log.read_text(errors="replace").splitlines()]
        times = [match for match in times if match]
        if len(times) == 0:
            raise Missing(f"no elapsed time in {log}")
        for match in times:
            hours, minutes, secs = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
    return seconds


def synth_cells(path):
    if not path.is_file():
        raise Missing(f"missing {path}")
    counts = [CELLS.match(line) for line in path.read_text().splitlines()]
    counts = [int(match[1]) for match in counts if match]
    if len(counts) != 1:
        raise Missing(f"expected one cell count in {path}, found {len(counts)}")
    return counts[0]


def timing(path):
    if not path.is_file():
        raise Missing(f"missing {path}")
    slack = {}
    counts = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = SLACK.match(line)
        count = COUNT.match(line)
        if match:
            key = (match[1], match[2])
            if key in slack:
                raise Missing(f"second {key[0]} {key[1]} slack at line {number} of {path}")
            slack[key] = float(match[3])
        elif count:
            counts[count[1]] = int(count[2])
        else:
            raise Missing(f"unparsed line {number} of {path}: {line}")
    for key in CHECKS:
        if key not in slack:
            raise Missing(f"no {key[0]} {key[1]} slack in {path}")
    if "unrouted" not in counts:
        raise Missing(f"no unrouted count in {path}")
    return slack, counts


def unit_row(build, unit):
    unit_dir = build / unit
    design = design_of(unit_dir)
    log_dir = unit_dir / "logs" / PLATFORM / design / "base"
    report_dir = unit_dir / "reports" / PLATFORM / design / "base"
    synth_path = log_dir / "2_1_floorplan.json"
    final_path = log_dir / "6_report.json"
    route_path = log_dir / "5_2_route.json"
    synth = metrics(synth_path)
    final = metrics(final_path)
    route = metrics(route_path)
    slack, counts = timing(report_dir / "pnr_timing.rpt")
    row = {
        "unit": unit,
        "design": design,
        "cells": synth_cells(report_dir / "synth_stat.txt"),
        "macros": metric(synth, "floorplan__design__instance__count__macros", synth_path),
        "area": metric(final, "finish__design__instance__area", final_path),
        "util": 100 * metric(final, "finish__design__instance__utilization", final_path),
        "slack": [slack[key] for key in CHECKS],
        "drc": metric(route, "detailedroute__route__drc_errors", route_path),
        "unrouted": counts["unrouted"],
        "minutes": run_time(log_dir) / 60,
    }
    row["pass"] = (min(slack.values()) >= 0 and row["drc"] == 0 and row["unrouted"] == 0)
    return row


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_summary.py PNR_DIR UNIT...")
    build = Path(sys.argv[1])
    failed = 0
    print(f"{'Unit':<12} {'Design':<26} {'Cells':>8} {'Macros':>6} {'Area um2':>10} "
          f"{'Util %':>6} {'Setup WC':>9} {'Hold WC':>8} {'Setup BC':>9} {'Hold BC':>8} {'DRC':>5} {'Unrouted':>8} "
          f"{'Minutes':>7}  Result")
    for unit in sys.argv[2:]:
        try:
            row = unit_row(build, unit)
        except (Missing, json.JSONDecodeError, OSError) as error:
            print(f"{unit:<12} FAIL ({error})")
            failed += 1
            continue
        verdict = "PASS" if row["pass"] else "FAIL"
        failed += 0 if row["pass"] else 1
        print(f"{row['unit']:<12} {row['design']:<26} {row['cells']:>8} {row['macros']:>6} "
              f"{row['area']:>10.0f} {row['util']:>6.1f} {row['slack'][0]:>9.0f} {row['slack'][1]:>8.0f} "
              f"{row['slack'][2]:>9.0f} {row['slack'][3]:>8.0f} {row['drc']:>5} {row['unrouted']:>8} "
              f"{row['minutes']:>7.1f}  {verdict}")
    print(f"{len(sys.argv) - 2 - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
