#!/usr/bin/env python3
# usage: report.py merged.dat rtl-list waivers
import re
import sys

TARGET = 90.0

# keys of one point are separated by \001, each key from its value by \002
POINT = re.compile(r"^C '(.*)' (\d+)$")


def ranges(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_waivers(path):
    excluded, shortfalls, unhit = {}, {}, {}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 3)
            kind = fields[0]
            if kind == "exclude" and len(fields) == 4:
                excluded.setdefault(fields[1], set()).update(ranges(fields[2]))
            elif kind == "shortfall" and len(fields) >= 3:
                shortfalls[fields[1]] = " ".join(fields[2:])
            elif kind == "unhit" and len(fields) >= 3:
                unhit[fields[1]] = " ".join(fields[2:])
            else:
                sys.exit(f"FAIL {path}:{number}: unparsed waiver: {text}")
    return excluded, shortfalls, unhit


def main():
    args = [a for a in sys.argv[1:] if a != "--missed"]
    missed = "--missed" in sys.argv
    if len(args) != 3:
        sys.exit("usage: report.py [--missed] merged.dat rtl-list waivers")
    data_path, list_path, waiver_path = args
    excluded, shortfalls, unhit_reasons = read_waivers(waiver_path)
    with open(list_path) as handle:
        units = [l.split("#")[0].strip() for l in handle]
    units = [u for u in units if u]

    # points merged over every instance of a module
    line_hits = {u: {} for u in units}
    branch_hits = {u: {} for u in units}
    bins = {}
    status = 0
    with open(data_path) as handle:
        for text in handle:
            text = text.rstrip("\n")
            if text.startswith("#") or not text:
                continue
            match = POINT.match(text)
            if not match:
                print(f"FAIL unparsed coverage line: {text[:120]}")
                status = 1
                continue
            keys = dict(f.split("\002", 1) for f in match.group(1).split("\001") if f)
            count = int(match.group(2))
            kind = keys.get("t")
            if kind == "covergroup":
                name = keys["h"]
                bins[name] = bins.get(name, 0) + count
                continue
            unit = keys.get("f")
            if unit not in line_hits or kind not in ("line", "branch"):
                continue
            skip = excluded.get(unit, set())
            line = int(keys["l"])
            if line in skip:
                continue
            point = (line, keys.get("n"), keys.get("o"))
            if kind == "branch" or keys.get("o") == "case":
                branch_hits[unit][point] = branch_hits[unit].get(point, 0) + count
            if kind == "line":
                for covered in ranges(keys.get("S", str(line))) - skip:
                    line_hits[unit][covered] = line_hits[unit].get(covered, 0) + count

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'unit':32} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    totals = [0, 0, 0, 0]
    for unit in units:
        lines, branches = line_hits[unit], branch_hits[unit]
        if not lines and not branches:
            # instances and continuous assignments only carry no line or branch points
            with open(unit) as handle:
                procedural = re.search(r"\b(always\w*|function|task)\b", handle.read())
            if procedural and unit not in excluded:
                print(f"FAIL {unit}: no coverage points in the data")
                status = 1
            else:
                print(f"{unit:32} {'no procedural code':>35}")
            continue
        row = [sum(1 for c in lines.values() if c), len(lines),
               sum(1 for c in branches.values() if c), len(branches)]
        totals = [a + b for a, b in zip(totals, row)]
        line_pct, branch_pct = percent(row[0], row[1]), percent(row[2], row[3])
        note = ""
        if min(line_pct, branch_pct) < TARGET:
            if unit in shortfalls:
                note = f"  known shortfall: {shortfalls[unit]}"
            else:
                note = "  FAIL below 90%"
                status = 1
        print(f"{unit:32} {row[0]:>6}/{row[1]:<6} {line_pct:6.1f} {row[2]:>6}/{row[3]:<6} "
              f"{branch_pct:6.1f}{note}")
        if missed:
            for line in sorted(l for l, c in lines.items() if not c):
                print(f"  missed line {line}")
            for point in sorted(p for p, c in branches.items() if not c):
                print(f"  missed branch {point[0]} ({point[2]})")
    line_pct, branch_pct = percent(totals[0], totals[1]), percent(totals[2], totals[3])
    print(f"{'total':32} {totals[0]:>6}/{totals[1]:<6} {line_pct:6.1f} "
          f"{totals[2]:>6}/{totals[3]:<6} {branch_pct:6.1f}")
    if min(line_pct, branch_pct) < TARGET:
        print("FAIL total below 90%")
        status = 1

    # cover points, bin by bin
    print()
    print(f"{'cover-point bin':60} {'hits':>9}")
    if not bins:
        print("FAIL no cover-point bins in the data")
        status = 1
    for name in sorted(bins):
        note = "  listed as unhit but hit" if bins[name] and name in unhit_reasons else ""
        if bins[name] == 0:
            if name in unhit_reasons:
                note = f"  unhit: {unhit_reasons[name]}"
            else:
                note = "  FAIL unhit, no reason listed"
                status = 1
        print(f"{name:60} {bins[name]:>9}{note}")
    for name in sorted(set(unhit_reasons) - set(bins)):
        print(f"FAIL listed bin {name} is not in the data")
        status = 1
    print(f"bins: {sum(1 for c in bins.values() if c)} of {len(bins)} hit")
    return status


if __name__ == "__main__":
    sys.exit(main())
