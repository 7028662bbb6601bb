#!/usr/bin/env python3
"""Pass check of a routed block from the layout flow's reports and logs."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")
NUMBER = r"-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"


class CheckError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    return path.read_text()


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise CheckError(f"{path} is not JSON: {error}") from error


def metric(metrics, key, path):
    if key not in metrics:
        raise CheckError(f"{path} lacks {key}")
    value = metrics[key]
    if isinstance(value, bool) or not isinstance(value, (int, float)):
        raise CheckError(f"{path}: {key} is not a number ({value!r})")
    return value


def parse_corners(path):
    """Worst slack per corner and check, and the net counts, from the hook's report.

    Every line is either known or fails the check, so a changed report never
    passes by being skipped.
    """
    slack = {}
    nets = {}
    section = None
    in_path = False
    known = re.compile(
        r"(Startpoint|Endpoint|Path Group|Path Type|Corner):|"
        r"\s+Delay\s+Time\s+Description$|-+$|\s+" + NUMBER + r"\s|\s+\(|"
        r"\s+" + NUMBER + r"$|No paths found\.$"
    )
    for number, line in enumerate(read_text(path).splitlines(), start=1):
        where = f"{path}:{number}"
        header = re.fullmatch(r"corner (\w+) (setup|hold)", line)
        count = re.fullmatch(r"(signal|unrouted) nets (\d+)", line)
        result = re.fullmatch(r"\s*(" + NUMBER + r")\s+slack \((MET|VIOLATED)\)", line)
        if header:
            section = (header.group(1), header.group(2))
            if section in slack:
                raise CheckError(f"{where}: second section for {section}")
            in_path = True
        elif count:
            nets[count.group(1)] = int(count.group(2))
            in_path = False
        elif result:
            if section is None or section in slack:
                raise CheckError(f"{where}: slack outside a section")
            slack[section] = float(result.group(1))
        elif not line.strip():
            continue
        elif in_path and known.match(line):
            if line.startswith("No paths found"):
                raise CheckError(f"{where}: no path for {section}")
            continue
        else:
            raise CheckError(f"{where}: line not understood: {line!r}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise CheckError(f"{path} has no {check} slack at the {corner} corner")
    for kind in ("signal", "unrouted"):
        if kind not in nets:
            raise CheckError(f"{path} lacks the {kind} net count")
    return slack, nets


def count_drc(path):
    """Violations in the router's DRC report, one per violation header line."""
    count = 0
    for number, line in enumerate(read_text(path).splitlines(), start=1):
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not re.match(r"\s+(srcs|bbox|congestion|comment)\s*[:=]", line):
            raise CheckError(f"{path}:{number}: line not understood: {line!r}")
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--results", type=Path, required=True)
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--logs", type=Path, required=True)
    parser.add_argument("--macros", type=int, default=8, help="SRAM macros the block must hold")
    args = parser.parse_args()

    failures = []
    try:
        final_path = args.logs / "6_report.json"
        final = read_metrics(final_path)
        route_path = args.logs / "5_2_route.json"
        route = read_metrics(route_path)
        die_area = metric(final, "finish__design__die__area", final_path)
        core_area = metric(final, "finish__design__core__area", final_path)
        utilization = metric(final, "finish__design__instance__utilization", final_path)
        cells = metric(final, "finish__design__instance__count__stdcell", final_path)
        macros = metric(final, "finish__design__instance__count__macros", final_path)
        drc_metric = metric(route, "detailedroute__route__drc_errors", route_path)
        setup_metric = metric(final, "finish__timing__setup__ws", final_path)
        hold_metric = metric(final, "finish__timing__hold__ws", final_path)
        drc = count_drc(args.reports / "5_route_drc.rpt")
        slack, nets = parse_corners(args.reports / "6_corners.rpt")
        for name in ("6_final.v", "6_final.gds", "6_final.odb"):
            if not (args.results / name).is_file():
                raise CheckError(f"missing result {args.results / name}")
    except CheckError as error:
        print(f"pnr: FAIL {error}")
        return 1

    print(f"die area {die_area / 1e6:.3f} mm2")
    print(f"core area {core_area / 1e6:.3f} mm2")
    print(f"utilization {utilization * 100:.1f} %")
    print(f"cells {int(cells)} standard cells and {int(macros)} macros")
    for corner in CORNERS:
        print(
            f"worst slack at {corner} corner: setup {slack[(corner, 'setup')]:+.3f} ns, "
            f"hold {slack[(corner, 'hold')]:+.3f} ns"
        )
    print(f"signal nets {nets['signal']}, unrouted {nets['unrouted']}")
    print(f"router DRC violations {drc}")

    if drc != drc_metric:
        failures.append(f"DRC report has {drc} violations, the route metrics {drc_metric}")
    # The worst slack over both corners must match the flow's own figure
    for check, value in (("setup", setup_metric), ("hold", hold_metric)):
        worst = min(slack[(corner, check)] for corner in CORNERS)
        if abs(worst - value) > 0.001:
            failures.append(f"worst {check} slack {worst:+.3f} ns disagrees with the metrics ({value:+.4f} ns)")
    if drc > 0:
        failures.append(f"{drc} DRC violations")
    if nets["unrouted"] > 0:
        failures.append(f"{nets['unrouted']} unrouted nets")
    for (corner, check), value in sorted(slack.items()):
        if value < 0:
            failures.append(f"negative {check} slack at the {corner} corner")
    if macros != args.macros:
        failures.append(f"{int(macros)} macros instead of {args.macros}")
    for failure in failures:
        print(f"pnr: FAIL {failure}")
    if failures:
        return 1
    print("pnr: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
