#!/usr/bin/env python3
# ============================================================================
# summary.py : layout results of each unit as README tables
# ============================================================================

import argparse
import json
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
FINAL_METRICS = (("routed", "finish__design__instance__count__stdcell"),
                 ("macros", "finish__design__instance__count__macros"),
                 ("area", "finish__design__instance__area"),
                 ("die", "finish__design__die__area"),
                 ("utilization", "finish__design__instance__utilization"))


def read_json(path):
    return json.loads(path.read_text()) if path.is_file() else {}


def read_text(path):
    return path.read_text().strip() if path.is_file() else None


def unit_result(folder, top):
    logs = folder / "logs" / "asap7" / top / "base"
    reports = folder / "reports" / "asap7" / top / "base"
    result = {"problems": [], "rtl": read_text(folder / "commit"),
              "seconds": read_text(folder / "seconds")}
    problems = result["problems"]

    synth = folder / "synth" / "results.txt"
    for line in (synth.read_text().splitlines() if synth.is_file() else []):
        words = line.split()
        if len(words) == 2 and words[0] == "cells":
            result["cells"] = int(words[1])

    drc = read_json(logs / "5_2_route.json").get("detailedroute__route__drc_errors")
    result["drc"] = drc
    if drc is None:
        problems.append("no router DRC count")
    elif drc != 0:
        problems.append(f"{drc} router DRC violations")

    final = read_json(logs / "6_report.json")
    for key, metric in FINAL_METRICS:
        result[key] = final.get(metric)
    if result["utilization"] is not None:
        result["utilization"] *= 100

    corners = reports / "6_corners.rpt"
    for line in (corners.read_text().splitlines()[1:] if corners.is_file() else []):
        corner, check, worst, total = line.split()
        result[(corner, check)] = (float(worst), float(total))
    for corner in CORNERS:
        for check in CHECKS:
            slack = result.get((corner, check))
            if slack is None:
                problems.append(f"no {check} slack at {corner}")
            elif slack[0] < 0:
                problems.append(f"{check} slack {slack[0]:.1f} ps at {corner}")
    if result["seconds"] is None:
        problems.append("not finished")
    return result


def number(value, form):
    return "\\-" if value is None else format(value, form)


def table(header, rows):
    widths = [max(len(row[i]) for row in [header] + rows) for i in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(h.ljust(w) for h, w in zip(header, widths)), rule]
    for row in rows:
        cells = [row[0].ljust(widths[0])] + [c.rjust(w) for c, w in zip(row[1:], widths[1:])]
        lines.append("  ".join(cells))
    return "\n".join(line.rstrip() for line in lines + [rule])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--tops", nargs="+", required=True)
    parser.add_argument("--build", type=Path, required=True)
    arguments = parser.parse_args()
    results = [(top, unit_result(arguments.build / unit, top))
               for unit, top in zip(arguments.units, arguments.tops)]

    # Size table
    rows = []
    for top, result in results:
        minutes = None if result["seconds"] is None else round(int(result["seconds"]) / 60)
        rows.append([f"``{top}``", number(result.get("cells"), ",d"),
                     number(result["routed"], ",d"), number(result["macros"], "d"),
                     number(result["area"], ",.0f"), number(result["die"], ",.0f"),
                     number(result["utilization"], ".1f"), number(result["drc"], ",d"),
                     number(minutes, "d"), result["rtl"] or "\\-"])
    print(table(["Unit", "Synth.", "Routed", "Macros", "Area", "Die", "Util.", "DRC",
                 "Min.", "RTL"], rows))
    print()

    # Slack table
    rows = []
    for top, result in results:
        row = [f"``{top}``"]
        for corner in CORNERS:
            for check in CHECKS:
                slack = result.get((corner, check))
                row += [number(None, "")] * 2 if slack is None else \
                    [f"{slack[0]:.1f}", f"{slack[1]:.1f}"]
        rows.append(row)
    print(table(["Unit", "WC setup", "TNS", "WC hold", "TNS", "BC setup", "TNS",
                 "BC hold", "TNS"], rows))
    print()

    # Verdict
    failed = [(top, result["problems"]) for top, result in results if result["problems"]]
    for top, problems in failed:
        print(f"FAIL   pnr {top}: {', '.join(problems)}")
    if failed:
        print(f"pnr: {len(failed)} of {len(results)} units fail")
        return 1
    print(f"pnr: all {len(results)} units routed without DRC violation and meet timing")
    return 0


if __name__ == "__main__":
    sys.exit(main())
