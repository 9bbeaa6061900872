#!/usr/bin/env python3
"""Line, branch and cover point figures per unit from a merged Verilator coverage file."""

import argparse
import fnmatch
import json
import os
import sys
from collections import defaultdict

TARGET = 90.0
BRANCH_KINDS = {"if", "elsif", "else", "case"}
POINT_FILES = ("dv/cov/ntv_cov_points.sv", "dv/cov/ntv_cov_bs.sv")
AREA_GAP = 3
AREAS = 5


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage data file")
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--exclusions", default="dv/cov/exclusions.tsv")
    parser.add_argument("--reasons", default="dv/cov/bin_reasons.tsv",
                        help="covergroup bins that stay empty, each with its reason")
    parser.add_argument("--json", required=True, help="machine-readable summary to write")
    return parser.parse_args()


def read_points(path, root):
    """Yield (fields, count) for every point of the file."""
    root = os.path.abspath(root)
    with open(path, encoding="utf-8", errors="replace") as data:
        for line in data:
            if not line.startswith("C '"):
                continue
            key, _, count = line.rstrip("\n").rpartition("' ")
            fields = {}
            for item in key[3:].split("\x01"):
                if "\x02" in item:
                    name, value = item.split("\x02", 1)
                    fields[name] = value
            path_text = os.path.abspath(os.path.join(root, fields.get("f", "")))
            fields["f"] = os.path.relpath(path_text, root)
            yield fields, int(count)


def line_span(fields):
    """Source lines that a line or branch point stands for."""
    text = fields.get("S")
    if not text:
        return [int(fields["l"])]
    lines = []
    for part in text.split(","):
        low, _, high = part.partition("-")
        lines.extend(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 3 or not fields[2].strip():
                sys.exit(f"coverage: {path}:{number}: expected pattern, lines and a reason")
            pattern, lines, _ = fields
            if lines == "*":
                span = None
            else:
                low, _, high = lines.partition("-")
                span = (int(low), int(high or low))
            rules.append((pattern, span))
    return rules


def read_reasons(path):
    """Patterns of covergroup bins (group.cross.bin) and why those bins stay empty."""
    reasons = []
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 2 or not fields[1].strip():
                sys.exit(f"coverage: {path}:{number}: expected a bin pattern and a reason")
            reasons.append((fields[0], fields[1]))
    return reasons


def reason_for(reasons, name):
    for pattern, reason in reasons:
        if fnmatch.fnmatchcase(name, pattern):
            return reason
    return None


def excluded(rules, path, line):
    for pattern, span in rules:
        if fnmatch.fnmatch(path, pattern) and (span is None or span[0] <= line <= span[1]):
            return True
    return False


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def areas(lines):
    """Runs of uncovered lines, with gaps of a few lines joined, largest first."""
    runs = []
    for line in sorted(lines):
        if runs and line - runs[-1][1] <= AREA_GAP:
            runs[-1][1] = line
            runs[-1][2] += 1
        else:
            runs.append([line, line, 1])
    return sorted(runs, key=lambda run: (-run[2], run[0]))


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    args = parse_args()
    rules = read_exclusions(os.path.join(args.root, args.exclusions))
    reasons = read_reasons(os.path.join(args.root, args.reasons))

    # Merge instances: a line or branch counts once, hit when any instance hit it
    line_hits = defaultdict(bool)
    branch_hits = defaultdict(bool)
    cover_hits = defaultdict(int)
    group_bins = defaultdict(int)
    crossed = set()
    skipped = 0
    for fields, count in read_points(args.data, args.root):
        path = fields["f"]
        kind = fields.get("t", "")
        if kind == "covergroup":
            if fields.get("bin_type") in ("ignore", "illegal"):
                continue
            name = fields.get("h", "")
            group_bins[(name, fields.get("cross") == "1")] += count
            if fields.get("cross") == "1":
                crossed.add(name.split(".")[0])
            continue
        if path in POINT_FILES and kind == "user":
            hier = fields.get("h", "")
            name = hier.split(".u_cov_points.")[-1].split(".u_cov_bs.")[-1]
            if path.endswith("ntv_cov_bs.sv"):
                name = "dbf_bs." + name
            cover_hits[name] += count
            continue
        if not path.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        line = int(fields["l"])
        if excluded(rules, path, line):
            skipped += 1
            continue
        for number in line_span(fields):
            line_hits[(path, number)] |= count > 0
        if kind == "branch" or fields.get("o") in BRANCH_KINDS:
            branch_hits[(path, line, fields.get("n", ""), fields.get("o", ""))] |= count > 0

    # Sum per unit
    units = defaultdict(lambda: {"lines": [0, 0], "branches": [0, 0], "missed": defaultdict(list)})
    for (path, line), hit in line_hits.items():
        unit = units[unit_of(path)]
        unit["lines"][1] += 1
        if hit:
            unit["lines"][0] += 1
        else:
            unit["missed"][path].append(line)
    for (path, _, _, _), hit in branch_hits.items():
        unit = units[unit_of(path)]
        unit["branches"][1] += 1
        unit["branches"][0] += int(hit)

    summary = {"target_percent": TARGET, "units": {}, "cover_points": {}, "excluded_points": skipped}
    total_lines = [0, 0]
    total_branches = [0, 0]
    print(f"coverage: {'unit':8} {'lines hit/total':>18} {'%':>6} {'branches hit/total':>20} {'%':>6}")
    for name in sorted(units):
        unit = units[name]
        lines, branches = unit["lines"], unit["branches"]
        for index in range(2):
            total_lines[index] += lines[index]
            total_branches[index] += branches[index]
        holes = []
        for path, missed in unit["missed"].items():
            for low, high, count in areas(missed):
                holes.append({"file": path, "first": low, "last": high, "lines": count})
        holes.sort(key=lambda hole: (-hole["lines"], hole["file"], hole["first"]))
        summary["units"][name] = {
            "lines_hit": lines[0], "lines": lines[1], "lines_percent": round(percent(*lines), 1),
            "branches_hit": branches[0], "branches": branches[1],
            "branches_percent": round(percent(*branches), 1),
            "largest_uncovered": holes[:AREAS],
        }
        flag = "" if min(percent(*lines), percent(*branches)) >= TARGET else "  below target"
        print(f"coverage: {name:8} {lines[0]:>8}/{lines[1]:<9} {percent(*lines):6.1f}"
              f" {branches[0]:>9}/{branches[1]:<10} {percent(*branches):6.1f}{flag}")
    print(f"coverage: {'total':8} {total_lines[0]:>8}/{total_lines[1]:<9} {percent(*total_lines):6.1f}"
          f" {total_branches[0]:>9}/{total_branches[1]:<10} {percent(*total_branches):6.1f}")
    summary["total"] = {
        "lines_hit": total_lines[0], "lines": total_lines[1],
        "lines_percent": round(percent(*total_lines), 1),
        "branches_hit": total_branches[0], "branches": total_branches[1],
        "branches_percent": round(percent(*total_branches), 1),
    }

    # Largest uncovered areas per unit
    for name in sorted(units):
        for hole in summary["units"][name]["largest_uncovered"]:
            print(f"coverage: uncovered {name}: {hole['file']}:{hole['first']}-{hole['last']}"
                  f" ({hole['lines']} lines)")

    # Cover points of the test plan
    missed_points = []
    for name in sorted(cover_hits):
        summary["cover_points"][name] = cover_hits[name]
        state = "hit" if cover_hits[name] else "NOT HIT"
        print(f"coverage: cover point {name}: {state} ({cover_hits[name]})")
        if not cover_hits[name]:
            missed_points.append(name)

    # Covergroup bins of the test plan: the crosses, and the coverpoints of groups without a cross
    summary["covergroups"] = {}
    empty_bins = []
    groups = defaultdict(lambda: [0, 0, 0])
    for (name, is_cross), count in sorted(group_bins.items()):
        group = name.split(".")[0]
        if group in crossed and not is_cross:
            continue
        reason = reason_for(reasons, name)
        groups[group][1] += 1
        if count:
            groups[group][0] += 1
        elif reason:
            groups[group][2] += 1
        else:
            empty_bins.append(name)
        summary["covergroups"][name] = {"count": count, "reason": None if count else reason}
    print(f"coverage: {'covergroup':16} {'bins hit':>9} {'total':>6} {'empty, with reason':>19}")
    for group in sorted(groups):
        hit, total, waived = groups[group]
        print(f"coverage: {group:16} {hit:>9} {total:>6} {waived:>19}")
    by_reason = defaultdict(list)
    for name, entry in summary["covergroups"].items():
        if entry["reason"]:
            by_reason[entry["reason"]].append(name)
    for reason in sorted(by_reason, key=lambda text: -len(by_reason[text])):
        print(f"coverage: {len(by_reason[reason])} bins empty because: {reason}")
        for name in by_reason[reason]:
            print(f"coverage:   {name}")
    for name in empty_bins:
        print(f"coverage: covergroup bin {name}: NOT HIT, no reason given")
    for pattern, _ in reasons:
        hit = [name for name, entry in summary["covergroups"].items()
               if entry["count"] and fnmatch.fnmatchcase(name, pattern)]
        if hit:
            print(f"coverage: note: reason pattern {pattern} also matches {len(hit)} hit bins,"
                  f" for example {hit[0]}")

    with open(args.json, "w", encoding="utf-8") as out:
        json.dump(summary, out, indent=2, sort_keys=True)
        out.write("\n")

    failures = []
    if not line_hits:
        failures.append("no RTL line points in the data")
    if not cover_hits:
        failures.append("no cover points in the data")
    if percent(*total_lines) < TARGET:
        failures.append(f"lines at {percent(*total_lines):.1f}% against {TARGET:.0f}%")
    if percent(*total_branches) < TARGET:
        failures.append(f"branches at {percent(*total_branches):.1f}% against {TARGET:.0f}%")
    if missed_points:
        failures.append(f"{len(missed_points)} cover points not hit")
    if not groups:
        failures.append("no covergroup bins in the data")
    if empty_bins:
        failures.append(f"{len(empty_bins)} covergroup bins not hit and without a reason")
    for failure in failures:
        print(f"coverage: FAILED: {failure}")
    if not failures:
        print("coverage: passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
