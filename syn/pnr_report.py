#!/usr/bin/env python3

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

SIGNOFF_LINES = [
    (re.compile(r"corner (\w+) (setup|hold) worst (\S+) tns (\S+)$"), "slack"),
    (re.compile(r"corner (\w+) (recovery|removal) worst (\S+)$"), "reset"),
    (re.compile(r"cells (\d+)$"), "cells"),
    (re.compile(r"area (\S+)$"), "area"),
    (re.compile(r"macros (\d+)$"), "macros"),
    (re.compile(r"unrouted nets (\d+)$"), "unrouted"),
]

PEAK_LINE = re.compile(r"Peak memory: (\d+)KB")

DRC_LINES = re.compile(r"\s*(srcs:|bbox|type:|layer|comment:)")

# Flow steps whose hold repair is reported on its own, by log name
HOLD_STEPS = (("4_1_cts", "after the clock tree"), ("5_1_grt", "after global route"))


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing {path.name}")
    figures = {}
    for line in path.read_text().splitlines():
        for pattern, kind in SIGNOFF_LINES:
            match = pattern.match(line.strip())
            if not match:
                continue
            if kind == "slack":
                corner, check, worst, total = match.groups()
                figures[(corner, check)] = (float(worst), float(total))
            elif kind == "reset":
                corner, check, worst = match.groups()
                figures[(corner, check)] = float(worst)
            elif kind == "area":
                figures["area"] = float(match.group(1))
            else:
                figures[kind] = int(match.group(1))
            break
        else:
            raise ReportError(f"{path.name}: cannot parse '{line}'")
    for key in ["cells", "area", "macros", "unrouted"] + [
        (corner, check) for corner in CORNERS for check in ("setup", "hold", "recovery", "removal")
    ]:
        if key not in figures:
            raise ReportError(f"{path.name}: no line for {key}")
    return figures


def read_drc(path):
    # The router writes the file on every run, empty when it is clean
    if not path.is_file():
        raise ReportError(f"missing {path.name}")
    count = 0
    for line in path.read_text().splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not DRC_LINES.match(line):
            raise ReportError(f"{path.name}: cannot parse '{line}'")
    return count


def read_equivalence(folder):
    status_file, rule_file = folder / "status", folder / "x_rule"
    if not status_file.is_file():
        raise ReportError("missing equivalence status")
    status = status_file.read_text().strip()
    verdicts = {"exit 0": "proved", "exit 1": "not equal", "exit 2": "no answer"}
    verdict = verdicts.get(status, status)
    if not rule_file.is_file():
        raise ReportError("missing equivalence x_rule")
    rule = rule_file.read_text().strip()
    return verdict, ("" if rule == "none" else f" ({rule})")


def read_times(path):
    if not path.is_file():
        raise ReportError("missing time.txt")
    times = {}
    for line in path.read_text().splitlines():
        match = re.match(r"(layout|equivalence) (\d+)$", line.strip())
        if not match:
            raise ReportError(f"time.txt: cannot parse '{line}'")
        times[match.group(1)] = int(match.group(2))
    return times


def read_peak_memory(folder):
    # Each step of the flow ends its log with its wall time and peak memory
    logs = sorted(folder.glob("*.log"))
    if not logs:
        raise ReportError("no flow logs")
    peaks = {}
    for log in logs:
        match = PEAK_LINE.search(log.read_text(errors="replace"))
        if match:
            peaks[log.stem] = int(match.group(1))
    if not peaks:
        raise ReportError("no peak memory in the flow logs")
    step = max(peaks, key=peaks.get)
    return peaks[step] / 1024 / 1024, step


def read_hold_patterns(path):
    patterns = []
    for line in Path(path).read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        kind, _, expression = line.partition(" ")
        if kind not in ("count", "none") or not expression:
            raise ReportError(f"{path}: cannot parse '{line}'")
        pattern = re.compile(expression)
        if (kind == "count") != (pattern.groups == 1):
            raise ReportError(f"{path}: a count line takes one group, a none line none")
        patterns.append((kind, pattern))
    if not any(kind == "count" for kind, _ in patterns):
        raise ReportError(f"{path}: no count line")
    return patterns


def read_hold_buffers(folder, patterns):
    # A step without a line that ends its hold repair has no count, never zero
    counts = {}
    for log in sorted(folder.glob("*.log")):
        inserted, repairs = 0, 0
        for line in log.read_text(errors="replace").splitlines():
            for kind, pattern in patterns:
                match = pattern.search(line)
                if match:
                    repairs += 1
                    if kind == "count":
                        inserted += int(match.group(1))
                    break
        if repairs:
            counts[log.stem] = inserted
    for step, _ in HOLD_STEPS:
        if step not in counts:
            raise ReportError(f"no hold repair in {step}.log")
    return counts


def report_run(folder, run, hold_patterns):
    base = Path(folder) / run
    reports = base / "reports" / "asap7" / f"dgs_{run}" / "base"
    figures = read_signoff(reports / "signoff.txt")
    drc = read_drc(reports / "5_route_drc.rpt")
    equivalence, rule = read_equivalence(base / "eq")
    times = read_times(base / "time.txt")
    logs = base / "logs" / "asap7" / f"dgs_{run}" / "base"
    peak, peak_step = read_peak_memory(logs)
    hold_buffers = read_hold_buffers(logs, hold_patterns)

    print(f"pnr-{run}")
    print(f"  cells {figures['cells']}, area {figures['area']:.1f} um2, macros {figures['macros']}")
    for corner in CORNERS:
        setup, setup_total = figures[(corner, "setup")]
        hold, _ = figures[(corner, "hold")]
        print(f"  {corner}: WNS {min(setup, 0.0):.1f} ps, TNS {setup_total:.1f} ps, "
              f"worst setup {setup:.1f} ps, worst hold {hold:.1f} ps, "
              f"recovery {figures[(corner, 'recovery')]:.1f} ps, "
              f"removal {figures[(corner, 'removal')]:.1f} ps")
    print(f"  unrouted nets {figures['unrouted']}, DRC {drc}, equivalence {equivalence}{rule}")
    steps = [f"{hold_buffers[step]} {label}" for step, label in HOLD_STEPS]
    print(f"  hold buffers: {', '.join(steps)}, {sum(hold_buffers.values())} in all")
    print(f"  time: layout {times.get('layout', '?')} s, "
          f"equivalence {times.get('equivalence', '?')} s, "
          f"peak memory {peak:.1f} GB ({peak_step})")

    misses = []
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if figures[(corner, check)][0] < 0.0:
                misses.append(f"{check} at {corner}")
        for check in ("recovery", "removal"):
            if figures[(corner, check)] < 0.0:
                misses.append(f"{check} at {corner}")
    if figures["unrouted"]:
        misses.append("unrouted nets")
    if drc:
        misses.append("DRC")
    if equivalence != "proved":
        misses.append("equivalence")
    if "equivalence" not in times or "layout" not in times:
        misses.append("run time")
    return misses


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--hold-patterns", required=True,
                        help="log lines that end a hold repair")
    parser.add_argument("folder")
    parser.add_argument("runs", nargs="+")
    arguments = parser.parse_args()
    folder, runs = arguments.folder, arguments.runs
    try:
        hold_patterns = read_hold_patterns(arguments.hold_patterns)
    except (ReportError, OSError, re.error) as error:
        sys.exit(f"pnr: {error}")
    failed = []
    for run in runs:
        try:
            misses = report_run(folder, run, hold_patterns)
        except (ReportError, ValueError) as error:
            print(f"pnr-{run}\n  FAIL: {error}")
            failed.append(run)
            continue
        if misses:
            print(f"  FAIL: {', '.join(misses)}")
            failed.append(run)
        else:
            print("  pass")
    if failed:
        print(f"pnr: {len(failed)} of {len(runs)} runs fail: {' '.join(failed)}")
        sys.exit(1)
    print(f"pnr: all {len(runs)} runs pass")


if __name__ == "__main__":
    main()
