#!/usr/bin/env python3
"""Check the place-and-route results of each unit against the release rules."""

import json
import sys
from pathlib import Path

PLATFORM = "asap7"


def load_metrics(log_dir, stage):
    path = log_dir / f"{stage}.json"
    if not path.is_file():
        return None
    with path.open() as handle:
        return json.load(handle)


def check_unit(work, unit):
    design = f"bsp_{unit}"
    log_dir = work / unit / "logs" / PLATFORM / design / "base"
    route = load_metrics(log_dir, "5_2_route")
    final = load_metrics(log_dir, "6_report")
    if route is None or final is None:
        return [f"no route or final metrics in {log_dir}"], None

    # Read the figures the release rules name
    figures = {
        "cells": final.get("finish__design__instance__count__stdcell"),
        "drc": route.get("detailedroute__route__drc_errors"),
        "setup_ps": final.get("finish__timing__setup__ws"),
        "hold_ps": final.get("finish__timing__hold__ws"),
    }
    problems = [f"no {name} figure" for name, value in figures.items() if value is None]
    if problems:
        return problems, figures
    if figures["drc"] != 0:
        problems.append(f"{figures['drc']} router DRC violations")
    if figures["setup_ps"] < 0:
        problems.append(f"setup slack {figures['setup_ps']:.0f} ps")
    if figures["hold_ps"] < 0:
        problems.append(f"hold slack {figures['hold_ps']:.0f} ps")
    return problems, figures


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_check.py WORK_DIR UNIT [UNIT ...]")
    work = Path(sys.argv[1])
    failed = 0

    # Report each unit on one line
    print(f"{'unit':<10} {'cells':>8} {'drc':>5} {'setup ps':>9} {'hold ps':>8}  result")
    for unit in sys.argv[2:]:
        problems, figures = check_unit(work, unit)
        if figures and None not in figures.values():
            row = (f"{unit:<10} {figures['cells']:>8} {figures['drc']:>5} "
                   f"{figures['setup_ps']:>9.0f} {figures['hold_ps']:>8.0f}")
        else:
            row = f"{unit:<10} {'-':>8} {'-':>5} {'-':>9} {'-':>8}"
        print(f"{row}  {'FAIL ' + ', '.join(problems) if problems else 'PASS'}")
        failed += bool(problems)

    print(f"pnr: {len(sys.argv) - 2 - failed} units passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
