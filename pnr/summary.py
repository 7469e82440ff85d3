#!/usr/bin/env python3
# ============================================================================
# summary.py : layout results of each unit and their checks
# ============================================================================

import argparse
import json
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def read_metrics(path):
    if not path.is_file():
        return {}
    return json.loads(path.read_text())


def read_corners(path):
    slacks = {}
    if not path.is_file():
        return slacks
    for line in path.read_text().splitlines()[1:]:
        words = line.split()
        if len(words) != 4:
            raise ValueError(f"{path}: unparsed line: {line}")
        corner, check, worst, total = words
        slacks[(corner, check)] = (float(worst), float(total))
    return slacks


def unit_result(build, unit, top):
    folder = build / unit
    logs = folder / "logs" / "asap7" / top / "base"
    reports = folder / "reports" / "asap7" / top / "base"
    problems = []
    result = {"unit": unit}

    synth = folder / "synth" / "results.txt"
    if synth.is_file():
        for line in synth.read_text().splitlines():
            words = line.split()
            if len(words) == 2 and words[0] in ("cells", "registers"):
                result[words[0]] = int(words[1])
    if "cells" not in result:
        problems.append("no synthesis results")

    route = read_metrics(logs / "5_2_route.json")
    drc = route.get("detailedroute__route__drc_errors")
    if drc is None:
        problems.append("no router DRC count")
    else:
        result["drc"] = int(drc)
        if drc != 0:
            problems.append(f"{drc} router DRC violations")

    final = read_metrics(logs / "6_report.json")
    for key, metric in (("routed", "finish__design__instance__count__stdcell"),
                        ("macros", "finish__design__instance__count__macros"),
                        ("area", "finish__design__instance__area"),
                        ("die", "finish__design__die__area"),
                        ("utilization", "finish__design__instance__utilization")):
        if metric not in final:
            problems.append(f"no {metric}")
        else:
            result[key] = final[metric]
    if "utilization" in result:
        result["utilization"] *= 100

    slacks = read_corners(reports / "6_corners.rpt")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                problems.append(f"no {check} slack at {corner}")
                continue
            worst, total = slacks[(corner, check)]
            result[f"{corner}_{check}"] = (worst, total)
            if worst < 0:
                problems.append(f"{check} slack {worst:.1f} ps at {corner}")

    seconds = folder / "seconds"
    if seconds.is_file():
        result["seconds"] = int(seconds.read_text())
    else:
        problems.append("no run time")

    result["problems"] = problems
    return result


def cell(result, key, form):
    value = result.get(key)
    if value is None:
        return "-"
    if isinstance(value, tuple):
        return "/".join(format(part, form) for part in value)
    return format(value, form)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--tops", nargs="+", required=True)
    parser.add_argument("--build", type=Path, required=True)
    arguments = parser.parse_args()
    if len(arguments.units) != len(arguments.tops):
        sys.exit("summary.py: one top for each unit")

    # Results table
    columns = ["unit", "synth_cells", "routed_cells", "macros", "area_um2", "die_um2",
               "util_%", "drc"]
    columns += [f"{corner}_{check}_wns/tns_ps" for corner in CORNERS for check in CHECKS]
    columns += ["seconds"]
    print("  ".join(columns))
    failed = []
    for unit, top in zip(arguments.units, arguments.tops):
        result = unit_result(arguments.build, unit, top)
        row = [unit, cell(result, "cells", "d"), cell(result, "routed", "d"),
               cell(result, "macros", "d"), cell(result, "area", ".0f"),
               cell(result, "die", ".0f"), cell(result, "utilization", ".1f"),
               cell(result, "drc", "d")]
        row += [cell(result, f"{corner}_{check}", ".1f")
                for corner in CORNERS for check in CHECKS]
        row += [cell(result, "seconds", "d")]
        print("  ".join(row))
        if result["problems"]:
            failed.append((unit, result["problems"]))

    # Verdict
    for unit, problems in failed:
        print(f"FAIL   pnr {unit}: {', '.join(problems)}")
    if failed:
        print(f"pnr: {len(failed)} of {len(arguments.units)} units fail")
        return 1
    print(f"pnr: all {len(arguments.units)} units routed without DRC violation and meet timing")
    return 0


if __name__ == "__main__":
    sys.exit(main())
