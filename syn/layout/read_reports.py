#!/usr/bin/env python3
"""Print the sign-off figures of each laid-out unit and fail on any miss."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FIELDS = ("cells", "macros", "area", "utilization", "unrouted")


def read_signoff(path):
    figures = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 4 and words[0] in ("setup", "hold") and words[1] in CORNERS:
            figures[(words[0], words[1])] = (float(words[2]), float(words[3]))
        elif len(words) == 2 and words[0] in FIELDS:
            figures[words[0]] = float(words[1])
        else:
            raise ValueError(f"{path}: unexpected line '{line}'")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (check, corner) not in figures:
                raise ValueError(f"{path}: no {check} figure at {corner}")
    for field in FIELDS:
        if field not in figures:
            raise ValueError(f"{path}: no {field} figure")
    return figures


def count_drc(path):
    return sum(1 for line in path.read_text().splitlines() if re.match(r"\s*violation type:", line))


def main():
    header = (
        f"{'unit':16} {'cells':>7} {'macros':>6} {'area um2':>9} {'util %':>6} "
        f"{'WC setup':>9} {'WC hold':>8} {'BC setup':>9} {'BC hold':>8} "
        f"{'setup TNS':>10} {'hold TNS':>9} {'DRC':>4} {'open':>4}  result"
    )
    print("slacks in ps, setup at the slow corner (WC), hold at the fast one (BC)")
    print(header)
    failed = False
    for unit_dir in map(Path, sys.argv[1:]):
        unit = unit_dir.name
        reports = unit_dir / "flow" / "reports" / "asap7" / unit / "base"
        try:
            figures = read_signoff(reports / "signoff.rpt")
            drc = count_drc(reports / "5_route_drc.rpt")
        except (OSError, ValueError) as error:
            print(f"{unit:16} no result: {error}")
            failed = True
            continue
        setup_wc, setup_tns = figures[("setup", "WC")]
        hold_bc, hold_tns = figures[("hold", "BC")]
        misses = []
        if setup_wc < 0 or figures[("setup", "BC")][0] < 0:
            misses.append("setup")
        if hold_bc < 0 or figures[("hold", "WC")][0] < 0:
            misses.append("hold")
        if drc:
            misses.append("drc")
        if figures["unrouted"]:
            misses.append("unrouted")
        failed = failed or bool(misses)
        print(
            f"{unit:16} {figures['cells']:7.0f} {figures['macros']:6.0f} {figures['area']:9.1f} "
            f"{figures['utilization']:6.1f} {setup_wc:9.1f} {figures[('hold', 'WC')][0]:8.1f} "
            f"{figures[('setup', 'BC')][0]:9.1f} {hold_bc:8.1f} {setup_tns:10.1f} {hold_tns:9.1f} "
            f"{drc:4d} {figures['unrouted']:4.0f}  {'miss ' + ','.join(misses) if misses else 'met'}"
        )
    return 1 if failed or len(sys.argv) < 2 else 0


if __name__ == "__main__":
    sys.exit(main())
