#!/usr/bin/env python3
# ============================================================================
# report.py : merged line, branch and cover point figures with their checks
# ============================================================================

import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0


def fail(text):
    print(f"coverage: {text}")
    sys.exit(1)


# ============================================================================
# Coverage files
# ============================================================================

# A point is a line C '<fields>' <count>, the fields joined by \001 and each
# name parted from its value by \002.
def read_points(path, points):
    seen = 0
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not text or text.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            fail(f"{path}:{number}: unparsed line")
        fields = dict(item.split("\002", 1) for item in match.group(1).split("\001") if item)
        kind = fields.get("t")
        if kind in ("line", "branch"):
            key = (kind, fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""),
                   fields.get("S", ""))
        elif kind == "covergroup":
            key = (kind, fields["page"].split("/", 1)[1] + "." + fields["h"].split(".", 1)[1])
        else:
            continue
        points[key] += int(match.group(2))
        seen += 1
    if seen == 0:
        fail(f"{path}: no coverage points")


def line_numbers(spec):
    for part in filter(None, spec.split(",")):
        first, _, last = part.partition("-")
        yield from range(int(first), int(last or first) + 1)


# ============================================================================
# Exclusions and known shortfalls
# ============================================================================

# path, first line, last line, the text of the first line, reason; a path
# that ends in / with lines "all" takes a whole folder
def read_exclusions(path, root):
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 4 or not fields[3].strip():
            fail(f"{path}:{number}: needs path, lines, first line's text and a reason, tab-separated")
        name, lines, first_text, reason = fields
        if lines == "all":
            rows.append((name, 0, 1 << 30, reason))
            continue
        first, _, last = lines.partition("-")
        first, last = int(first), int(last or first)
        source = (root / name).read_text().splitlines() if (root / name).is_file() else []
        if len(source) < first or source[first - 1].strip() != first_text.strip():
            fail(f"{path}:{number}: {name}:{first} no longer reads '{first_text.strip()}', "
                 "so the exclusion must be moved or dropped")
        rows.append((name, first, last, reason))
    return rows


def excluded(rows, name, line):
    for prefix, first, last, _ in rows:
        if (name == prefix or (prefix.endswith("/") and name.startswith(prefix))) \
                and first <= line <= last:
            return True
    return False


def read_known(path):
    floors, bins = {}, []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) < 3:
            fail(f"{path}:{number}: needs a measure, a figure or pattern, and a reason")
        measure, value, reason = fields
        if measure in ("lines", "branches"):
            floors[measure] = (float(value), reason)
        elif measure == "cover":
            bins.append((value, reason))
        else:
            fail(f"{path}:{number}: unknown measure {measure}")
    return floors, bins


# ============================================================================
# Figures
# ============================================================================

def main():
    root, exclusion_file, known_file, out = (Path(arg) for arg in sys.argv[1:5])
    files = [Path(arg) for arg in sys.argv[5:]]
    if not files:
        fail("no coverage file to merge")
    points = defaultdict(int)
    for path in files:
        read_points(path, points)
    exclusions = read_exclusions(exclusion_file, root)
    floors, known_bins = read_known(known_file)

    lines = defaultdict(int)
    branches = {}
    bins = {}
    for key, count in points.items():
        if key[0] == "covergroup":
            bins[key[1]] = count
            continue
        kind, name, line, column, branch, spec = key
        if not name.startswith("rtl/"):
            continue
        if kind == "line":
            for number in line_numbers(spec):
                if not excluded(exclusions, name, number):
                    lines[(name, number)] = max(lines[(name, number)], count)
        elif not excluded(exclusions, name, line):
            branch_key = (name, line, column, branch)
            branches[branch_key] = branches.get(branch_key, 0) + count

    missed_lines = sorted(key for key, count in lines.items() if count == 0)
    missed_branches = sorted(key for key, count in branches.items() if count == 0)
    missed_bins = sorted(name for name, count in bins.items() if count == 0)

    with open(out / "uncovered.txt", "w") as report:
        report.write("# lines never run\n")
        for name, number in missed_lines:
            report.write(f"{name}:{number}\n")
        report.write("# branches never taken\n")
        for name, number, _, branch in missed_branches:
            report.write(f"{name}:{number} {branch}\n")
        report.write("# cover points never hit\n")
        for name in missed_bins:
            report.write(f"{name}\n")

    failed = False
    for measure, total, missed in (("lines", len(lines), len(missed_lines)),
                                   ("branches", len(branches), len(missed_branches))):
        if total == 0:
            fail(f"no {measure} of rtl/ in the coverage files")
        figure = 100.0 * (total - missed) / total
        text = f"{measure:9s}{figure:6.1f} %  {total - missed} of {total}, target {TARGET:.0f} %"
        if figure >= TARGET:
            print(f"PASS   {text}")
        elif measure in floors and figure >= floors[measure][0]:
            print(f"KNOWN  {text}, listed at {floors[measure][0]:.1f} %: {floors[measure][1]}")
        else:
            failed = True
            print(f"FAIL   {text}")

    if not bins:
        fail("no cover points in the coverage files")
    unmet = []
    for name in missed_bins:
        reasons = [reason for pattern, reason in known_bins if fnmatch.fnmatchcase(name, pattern)]
        if reasons:
            print(f"KNOWN  cover point {name} never hit: {reasons[0]}")
        else:
            unmet.append(name)
            print(f"FAIL   cover point {name} never hit")
    print(f"cover    {len(bins) - len(missed_bins)} of {len(bins)} points hit, "
          f"{len(missed_bins) - len(unmet)} listed as known")
    failed |= bool(unmet)
    print(f"coverage: {len(files)} runs merged, uncovered items in {out / 'uncovered.txt'}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
