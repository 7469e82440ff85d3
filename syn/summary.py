#!/usr/bin/env python3
# ============================================================================
# summary.py : unit-by-unit synthesis results
# ============================================================================
"""Summary of make synth, one line per run, failing on any open point.

Each run folder holds summary.txt (one figure per line) and outputs.txt (one
line per output bit: class, port, start points; the class is register,
constant, box or logic), both written by the synthesis script. A run fails
when either file is missing or unreadable, or when the slack of the
synthesizer's layout estimate (wires, clock tree and the buffers of high
fan-out nets) is missing or negative. The slack before any buffering is
listed beside it. Output bits with logic after their register are counted,
not failed: the port delays of the constraints bound them (syn/mnd_llc.sdc).
"""

import argparse
import sys
from pathlib import Path


def read_figures(path):
    figures = {}
    for line in path.read_text().splitlines():
        words = line.split(None, 1)
        if len(words) == 2:
            figures[words[0]] = words[1].strip()
    return figures


def check_run(folder):
    """Figures of one run and the reasons it fails, if any."""
    problems = []
    summary_file = folder / "summary.txt"
    outputs_file = folder / "outputs.txt"
    if not summary_file.is_file():
        return {}, ["no summary.txt (run failed or did not finish)"]
    figures = read_figures(summary_file)
    for key in ("top", "cells", "worst_slack", "estimate_slack", "estimate_start", "estimate_end"):
        if figures.get(key, "none") == "none":
            problems.append(f"no {key} in summary.txt")
    try:
        if float(figures.get("estimate_slack", "nan")) < 0.0:
            problems.append(f"negative estimated slack {figures['estimate_slack']} ps")
        float(figures.get("worst_slack", "nan"))
    except ValueError:
        problems.append("slack not a number: "
                        f"{figures.get('estimate_slack')} / {figures.get('worst_slack')}")

    if not outputs_file.is_file():
        problems.append("no outputs.txt")
    else:
        lines = [line.split(None, 2) for line in outputs_file.read_text().splitlines() if line.strip()]
        if not lines:
            problems.append("outputs.txt is empty")
        for words in lines:
            if len(words) < 2 or words[0] not in ("register", "constant", "box", "logic"):
                problems.append(f"unreadable line in outputs.txt: {' '.join(words)}")
                break
    return figures, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", required=True, type=Path)
    parser.add_argument("--runs", required=True, nargs="+")
    args = parser.parse_args()

    failed = 0
    header = (f"{'run':<14} {'top':<18} {'cells':>9} {'estimate':>9} {'unbuffered':>10} {'outputs':>20} "
              f"{'mem_MB':>7}  latest path by the estimate")
    print(header)
    print("-" * len(header))
    notes = []
    for run in args.runs:
        figures, problems = check_run(args.build / run)
        slacks = []
        for key in ("estimate_slack", "worst_slack"):
            slack = figures.get(key, "none")
            try:
                slack = f"{float(slack):.1f}"
            except ValueError:
                pass
            slacks.append(slack)
        outputs = "/".join(figures.get(k, "-") for k in
                           ("outputs_register", "outputs_constant", "outputs_box", "outputs_logic"))
        print(f"{run:<14} {figures.get('top', '-'):<18} {figures.get('cells', '-'):>9} {slacks[0]:>9} "
              f"{slacks[1]:>10} {outputs:>20} {figures.get('memory_mb', '-'):>7}  "
              f"{figures.get('estimate_start', '-')} -> {figures.get('estimate_end', '-')}")
        if problems:
            failed += 1
            notes.extend(f"FAIL   {run}: {problem}" for problem in problems)
    print()
    print("slack in ps: estimate of the layout, and before any buffering (not checked)")
    print("outputs: registered / constant / from a black box / logic after a register")
    for note in notes:
        print(note)
    if failed:
        print(f"FAIL   {failed} of {len(args.runs)} runs")
        return 1
    print(f"PASS   {len(args.runs)} runs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
