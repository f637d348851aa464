"""Prints the layout figures of each unit folder under build/pnr, one line a unit.

With --rst first, the rows are printed as the body of a reStructuredText list-table
instead, for doc/implementation.rst.
"""

import json
import sys
from pathlib import Path

SUMMARY_KEYS = ["cells", "macros", "cell_area_um2", "macro_area_um2", "utilization_pct",
                "unrouted_nets", "setup_ws_ps_WC", "hold_ws_ps_WC", "setup_ws_ps_BC",
                "hold_ws_ps_BC"]
COLUMNS = ["unit", "cells", "macros", "area_um2", "util_%", "setup_WC", "hold_WC",
           "setup_BC", "hold_BC", "unrouted", "drc", "supply", "equivalence", "closed"]
SUPPLY_NETS = ["VDD", "VSS"]


def read_pairs(path):
    pairs = {}
    for line in path.read_text().splitlines():
        words = line.split(None, 1)
        if len(words) == 2:
            pairs[words[0]] = words[1].strip()
    return pairs


def unit_row(folder):
    """Returns the row of one unit and the list of what is missing."""
    missing = []
    synthesis = folder / "syn" / "summary.txt"
    top = read_pairs(synthesis).get("top") if synthesis.is_file() else None
    if top is None:
        return {"unit": folder.name, "closed": "no"}, [f"{synthesis}"]
    reports = folder / "reports" / "asap7" / top / "base"
    logs = folder / "logs" / "asap7" / top / "base"
    row = {"unit": folder.name, "synth_cells": read_pairs(synthesis).get("cells")}

    # LAYOUT SUMMARY
    summary_path = reports / "6_summary.txt"
    summary = read_pairs(summary_path) if summary_path.is_file() else {}
    if not summary:
        missing.append(f"{summary_path}")
    else:
        missing += [f"{summary_path}: {key}" for key in SUMMARY_KEYS if key not in summary]
    if not missing:
        row["cells"] = int(summary["cells"])
        row["macros"] = int(summary["macros"])
        row["area_um2"] = round(float(summary["cell_area_um2"]) + float(summary["macro_area_um2"]))
        row["util_%"] = float(summary["utilization_pct"])
        row["unrouted"] = int(summary["unrouted_nets"])
        for corner in ("WC", "BC"):
            row[f"setup_{corner}"] = float(summary[f"setup_ws_ps_{corner}"])
            row[f"hold_{corner}"] = float(summary[f"hold_ws_ps_{corner}"])

    # ROUTER DRC
    route_path = logs / "5_2_route.json"
    try:
        row["drc"] = int(json.loads(route_path.read_text())["detailedroute__route__drc_errors"])
    except (OSError, ValueError, KeyError):
        missing.append(f"{route_path}: detailedroute__route__drc_errors")

    # SUPPLY CHECK
    # Only a unit with blocks builds its own grid and checks it.
    if (folder / "blocks.txt").is_file():
        supply_path = reports / "2_4_supply.txt"
        supply = read_pairs(supply_path) if supply_path.is_file() else {}
        unread = [net for net in SUPPLY_NETS if supply.get(net) not in ("pass", "fail")]
        if unread:
            missing += [f"{supply_path}: {net}" for net in unread]
        failed = [net for net in SUPPLY_NETS if supply.get(net) == "fail"]
        if failed:
            row["supply"] = f"fail ({' '.join(failed)})"
        elif not unread:
            row["supply"] = "pass"

    # EQUIVALENCE
    equivalence_path = folder / "equivalence.txt"
    if equivalence_path.is_file():
        words = equivalence_path.read_text().split()
        if words[:1] == ["exit"] and len(words) == 2 and words[1].isdigit():
            row["equivalence"] = "pass" if words[1] == "0" else f"fail ({words[1]})"
            claim = folder / "equivalence" / "golden_x.txt"
            if claim.is_file() and claim.read_text().strip() == "dont_care":
                row["equivalence"] += ", x don't-care"
        else:
            row["equivalence"] = "not run"
            missing.append(f"{equivalence_path}: {' '.join(words)}")
    else:
        missing.append(f"{equivalence_path}")

    row["closed"] = "yes" if not missing and row["unrouted"] == 0 and row["drc"] == 0 \
        and min(row[f"{kind}_{corner}"] for kind in ("setup", "hold")
                for corner in ("WC", "BC")) >= 0 \
        and row["equivalence"].startswith("pass") \
        and row.get("supply", "pass") == "pass" else "no"
    return row, missing


RST_HEADER = ["unit and parameters", "cells after synthesis", "cells", "macros", "area (um^2)",
              "utilization (%)", "setup WC", "hold WC", "setup BC", "hold BC", "DRC",
              "equivalence", "closed"]


def rst_name(folder_name):
    """agc_fifo.DATA_W-384.DEPTH_LOG2-8 -> ``agc_fifo`` ``DATA_W=384 DEPTH_LOG2=8``"""
    words = folder_name.split(".")
    params = " ".join(word.replace("-", "=", 1) for word in words[1:])
    return f"``{words[0]}``" + (f" ``{params}``" if params else "")


def rst_value(value, grouped=False):
    if isinstance(value, float):
        return f"{value:.0f}" if abs(value) >= 100 else f"{value:.1f}"
    if grouped and value is not None and str(value).isdigit():
        return f"{int(value):,}"
    return "-" if value is None else str(value)


def print_rst(rows):
    print(".. list-table::")
    print("   :header-rows: 1")
    print()
    for index, title in enumerate(RST_HEADER):
        print(f"   {'*' if index == 0 else ' '} - {title}")
    for row in rows:
        values = [rst_name(row["unit"]), rst_value(row.get("synth_cells"), True),
                  rst_value(row.get("cells"), True), rst_value(row.get("macros")),
                  rst_value(row.get("area_um2"), True), rst_value(row.get("util_%")),
                  rst_value(row.get("setup_WC")), rst_value(row.get("hold_WC")),
                  rst_value(row.get("setup_BC")), rst_value(row.get("hold_BC")),
                  rst_value(row.get("drc")), rst_value(row.get("equivalence")),
                  rst_value(row.get("closed"))]
        for index, value in enumerate(values):
            print(f"   {'*' if index == 0 else ' '} - {value}")


def main():
    rst = sys.argv[1:2] == ["--rst"]
    folders = [Path(name) for name in sys.argv[1 + rst:]]
    if not folders:
        print("no unit folder given")
        return 1
    rows = []
    problems = []
    for folder in folders:
        row, missing = unit_row(folder)
        rows.append(row)
        problems += [f"{folder.name}: missing {item}" for item in missing]

    if rst:
        print_rst(rows)
        for problem in problems:
            print(problem, file=sys.stderr)
        return 0 if all(row.get("closed") == "yes" for row in rows) and not problems else 1

    widths = {column: max(len(column), *(len(str(row.get(column, "-"))) for row in rows))
              for column in COLUMNS}
    print("  ".join(column.ljust(widths[column]) for column in COLUMNS))
    for row in rows:
        print("  ".join(str(row.get(column, "-")).ljust(widths[column]) for column in COLUMNS))
    for problem in problems:
        print(problem)
    closed = all(row.get("closed") == "yes" for row in rows)
    return 0 if closed and not problems else 1


if __name__ == "__main__":
    sys.exit(main())
