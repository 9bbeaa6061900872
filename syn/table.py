#!/usr/bin/env python3
# Whole-design timing table from the part reports and the top-level model timing
import argparse
import os
import sys


RESET_KEYS = ("reset_setup_WC", "reset_hold_WC", "reset_setup_BC", "reset_hold_BC")


def read_lines(path):
    with open(path) as handle:
        return handle.read().splitlines()


def read_part(path):
    # Keep the summary lines above the first full path report
    part = {"ports": []}
    keys = ("design", "netlist", "cells", "flops", "macros", "area_um2", "buffers", "reg_path",
            "all_path", "hold_path", "boundary_cells", "reset_endpoints") + RESET_KEYS
    for line in read_lines(path):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "port":
            part["ports"].append(fields[1:])
        elif fields[0] in keys:
            part[fields[0]] = fields[1:]
    return part


def read_top(path):
    top = {"setup": [], "hold": [], "pulse": []}
    for line in read_lines(path):
        if line.startswith("Startpoint"):
            break
        fields = line.split()
        if not fields:
            continue
        if fields[0] in top:
            top[fields[0]].append(fields[1:])
        else:
            top[fields[0]] = fields[1:]
    return top


def path_text(fields):
    # slack depth start end, or untimed
    if not fields or fields[0] == "untimed":
        return "untimed", ""
    slack, depth, start, end = fields[:4]
    return slack, f"{start} -> {end} ({depth} cells)"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--parts-dir", required=True)
    parser.add_argument("--top-dir", required=True)
    parser.add_argument("--rows", type=int, default=15)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    problems = []
    worst_setup = None
    worst_hold = None

    def worse(current, value):
        return value if current is None or value < current else current

    # Print one row per unit from its own netlist
    print("Units on their own netlists (setup at WC, hold at BC, ideal clocks, before placement)")
    print(f"{'unit':<10} {'cells':>9} {'flops':>7} {'macros':>6} {'area_um2':>10} {'reg_ps':>9} "
          f"{'all_ps':>9} {'hold_ps':>8}  worst path")
    totals = [0, 0, 0, 0.0]
    parts = {}
    for unit in args.units:
        path = os.path.join(args.parts_dir, unit, "model", "ntv_part.rpt")
        if not os.path.exists(path):
            print(f"{unit:<10} no part report at {path}")
            problems.append(f"{unit} has no part report")
            continue
        part = read_part(path)
        if "cells" not in part or "hold_path" not in part:
            print(f"{unit:<10} part report at {path} is not complete")
            problems.append(f"{unit} has an incomplete part report")
            continue
        parts[unit] = part
        reg_slack, _ = path_text(part.get("reg_path"))
        all_slack, all_text = path_text(part.get("all_path"))
        hold_slack, _ = path_text(part.get("hold_path"))
        cells = int(part["cells"][0])
        flops = int(part["flops"][0])
        macros = int(part["macros"][0])
        area = float(part["area_um2"][0])
        totals = [totals[0] + cells, totals[1] + flops, totals[2] + macros, totals[3] + area]
        print(f"{unit:<10} {cells:>9} {flops:>7} {macros:>6} {area:>10.1f} {reg_slack:>9} "
              f"{all_slack:>9} {hold_slack:>8}  {all_text}")
        for value in (reg_slack,):
            if value != "untimed":
                worst_setup = worse(worst_setup, float(value))
        if hold_slack != "untimed":
            worst_hold = worse(worst_hold, float(hold_slack))
    print(f"{'total':<10} {totals[0]:>9} {totals[1]:>7} {totals[2]:>6} {totals[3]:>10.1f}")

    # Print the worst paths from the reset of every unit, after buffering
    print("\nReset paths on the unit netlists (rst_n buffered, slack in ps)")
    print(f"{'unit':<10} {'ends':>7} {'setup_WC':>9} {'hold_WC':>8} {'setup_BC':>9} {'hold_BC':>8}"
          "  worst setup path at WC")
    for unit, part in parts.items():
        slacks = [path_text(part.get(key))[0] for key in RESET_KEYS]
        if "untimed" in slacks and part.get("reset_endpoints", ["0"])[0] != "0":
            problems.append(f"{unit} has a reset path untimed")
        _, text = path_text(part.get("reset_setup_WC"))
        ends = part.get("reset_endpoints", ["-"])[0]
        print(f"{unit:<10} {ends:>7} {slacks[0]:>9} {slacks[1]:>8} {slacks[2]:>9} {slacks[3]:>8}  {text}")

    # Print the top-level paths between and around the unit models
    path = os.path.join(args.top_dir, "ntv_top.rpt")
    if not os.path.exists(path):
        print(f"\nno top-level report at {path}")
        problems.append("no top-level report")
    else:
        top = read_top(path)
        setup = top["setup"]
        cross = [row for row in setup if row[1] != row[2] and "port" not in (row[1], row[2])]
        print(f"\nTop level with unit models: {len(setup)} setup endpoints reported at WC")
        print("Worst cross-unit paths (setup, WC)")
        print(f"{'slack_ps':>9} {'from':<9} {'to':<9} {'top_cells':>9}  units  start -> end")
        for row in cross[:args.rows]:
            print(f"{row[0]:>9} {row[1]:<9} {row[2]:<9} {row[4]:>9}  {row[3]}  {row[5]} -> {row[6]}")
        if not cross:
            print("no cross-unit path reported")
        print("Worst path per unit pair (setup, WC)")
        pairs = {}
        for row in cross:
            pairs.setdefault((row[1], row[2]), row)
        for (start, end), row in sorted(pairs.items(), key=lambda item: float(item[1][0]))[:args.rows]:
            print(f"{row[0]:>9} {start:<9} {end:<9}  {row[5]} -> {row[6]}")
        ports = [row for row in setup if "port" in (row[1], row[2])]
        if ports:
            row = ports[0]
            print(f"Worst top-level port path: {row[0]} ps, {row[5]} -> {row[6]}")
        for row in setup:
            worst_setup = worse(worst_setup, float(row[0]))

        # Print the reset paths of the top, from the port into the unit models
        print(f"\nReset at the top ({top.get('reset_loads', ['-'])[0]} loads)")
        for key in RESET_KEYS:
            row = top.get(key)
            if not row or row[0] == "untimed":
                print(f"{key:<15} untimed")
                problems.append(f"top {key} untimed")
                continue
            print(f"{key:<15} {row[0]:>9}  {row[5]} -> {row[6]}")

        # Print the sync pulse copies with the registers each takes in its unit
        print("\nSync pulse copies")
        print(f"{'copy':<28} {'slack_ps':>9} {'hold_ps':>8}  unit pin, loads and registers in the unit")
        for row in top["pulse"]:
            name = row[0]
            slack = row[row.index("slack") + 1]
            hold = row[row.index("hold") + 1]
            loads = row[row.index("loads") + 1].split(",") if len(row) > row.index("loads") + 1 else []
            takers = []
            for load in loads:
                unit, _, pin = load.partition("/")
                part = parts.get("ntv_" + unit.removeprefix("u_"))
                fanout = "no part report"
                if part:
                    match = [port for port in part["ports"] if port[0] == pin]
                    if match:
                        fanout = f"{match[0][3]} loads, {match[0][5]} registers"
                    else:
                        fanout = "port not in part report"
                takers.append(f"{load} ({fanout})")
            print(f"{name:<28} {slack:>9} {hold:>8}  {'; '.join(takers) if takers else 'no load'}")
        if not top["pulse"]:
            print("no sync pulse copy found")
            problems.append("no sync pulse copy found at the top")

        # Print the hold paths of the top
        hold = top["hold"]
        print(f"\nHold at BC: {len(hold)} endpoints reported, worst first")
        print(f"{'slack_ps':>9} {'from':<9} {'to':<9}  start -> end")
        for row in hold[:args.rows]:
            print(f"{row[0]:>9} {row[1]:<9} {row[2]:<9}  {row[5]} -> {row[6]}")
        for row in hold:
            worst_hold = worse(worst_hold, float(row[0]))

    # Print the whole-design figures
    print("\nWhole design")
    print(f"setup_wns_ps {worst_setup if worst_setup is not None else 'none'} "
          "(unit register paths and top-level paths, WC)")
    print(f"hold_wns_ps {worst_hold if worst_hold is not None else 'none'} "
          "(unit internal paths and top-level paths, BC)")
    # Fail on a setup miss. Hold before the clock tree is not decided here, because the layout
    # repairs it and make pnr checks it at both corners.
    if worst_setup is not None and worst_setup < 0:
        problems.append(f"setup misses 3.125 ns by {-worst_setup} ps at WC")
    if worst_setup is None:
        problems.append("no setup path was timed")
    if problems:
        for problem in problems:
            print(f"table: {problem}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
