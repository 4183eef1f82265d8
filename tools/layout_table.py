#!/usr/bin/env python3
import argparse
import json
import math
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
REQUIRED_STEPS = ("2_1_floorplan", "3_3_place_gp", "4_1_cts", "5_1_grt", "5_2_route", "6_report")

HEADER = ("Block", "Cells (final, without tap and fill)", "Core area (um2)", "WC setup WNS / TNS (ps)",
          "WC hold (ps)", "BC setup (ps)", "BC hold (ps)", "DRC", "Unrouted nets", "Equivalence",
          "Reset check", "Layout time", "Layout peak memory")

EQ_EXIT_WORDS = {0: "proved", 1: "not equal", 2: "no answer", 3: "netlist refused",
                 4: "job refused", 5: "could not run"}
EQ_EXIT_VERDICTS = {0: "EQUIVALENT", 1: "NOT-EQUIVALENT", 2: "INCONCLUSIVE"}


class ReportError(Exception):
    def __init__(self, path, reason, cell="unreadable"):
        super().__init__(f"{path}: {reason}")
        self.cell = "missing" if reason == "missing" else cell


def read_text(path):
    if not path.is_file():
        raise ReportError(path, "missing")
    return path.read_text(errors="replace")


def number(text, path, line):
    try:
        value = float(text)
    except ValueError:
        raise ReportError(path, f"cannot read a number in line {line!r}")
    if not math.isfinite(value):
        raise ReportError(path, f"no finite value in line {line!r}")
    return value


def integer(text, path, line):
    if not re.fullmatch(r"\d+", text):
        raise ReportError(path, f"cannot read a count in line {line!r}")
    return int(text)


class Layout:
    def __init__(self, folder):
        self.folder = folder
        self.name = folder.name
        self.logs = folder / "logs" / PLATFORM / self.name / "base"
        self.reports = folder / "reports" / PLATFORM / self.name / "base"
        self._corners = None

    # CORNER REPORT
    # Every line must be one the corner script or the DRC count writes, and each only once.
    def corners(self):
        if self._corners is not None:
            return self._corners
        path = self.reports / "corners.txt"
        figures = {}
        for line in read_text(path).splitlines():
            if not line.strip():
                continue
            fields = line.split()
            if len(fields) == 6 and fields[0] in CORNERS and fields[1] in CHECKS \
                    and fields[2] == "worst_slack_ps" and fields[4] == "tns_ps":
                key = (fields[0], fields[1])
                value = (number(fields[3], path, line), number(fields[5], path, line))
            elif len(fields) == 4 and fields[0] == "signal_nets" and fields[2] == "unrouted":
                key = "unrouted"
                value = integer(fields[3], path, line)
            elif len(fields) == 4 and fields[0] == "die_um" and fields[2] == "x":
                key = "die"
                value = (number(fields[1], path, line), number(fields[3], path, line))
            elif len(fields) == 2 and fields[0] == "instances":
                key = "instances"
                value = integer(fields[1], path, line)
            elif fields[0] == "route_drc_violations":
                if len(fields) != 2:
                    raise ReportError(path, f"no violation count from the route log in line {line!r}")
                key = "drc"
                value = integer(fields[1], path, line)
            else:
                raise ReportError(path, f"cannot parse line {line!r}")
            if key in figures:
                raise ReportError(path, f"{key} given twice")
            figures[key] = value
        needed = [(corner, check) for corner in CORNERS for check in CHECKS]
        needed += ["unrouted", "instances", "drc"]
        for key in needed:
            if key not in figures:
                raise ReportError(path, f"no {key} line")
        self._corners = figures
        return figures

    def slack(self, corner, check):
        return self.corners()[(corner, check)]

    # FINAL METRICS
    def final_metric(self, key):
        path = self.logs / "6_report.json"
        try:
            metrics = json.loads(read_text(path))
        except json.JSONDecodeError as error:
            raise ReportError(path, f"not valid JSON ({error})")
        if key not in metrics:
            raise ReportError(path, f"no {key}")
        value = metrics[key]
        if isinstance(value, bool) or not isinstance(value, (int, float)) or not math.isfinite(value):
            raise ReportError(path, f"{key} is not a number")
        return value

    # The final metrics count every instance and each class apart, and the corner report
    # counts the same instances again.
    def cells(self):
        total = self.final_metric("finish__design__instance__count")
        if total != self.corners()["instances"]:
            raise ReportError(self.logs / "6_report.json",
                              f"{total} instances against {self.corners()['instances']} in the corner report")
        physical = sum(self.final_metric(f"finish__design__instance__count__class:{kind}")
                       for kind in ("fill_cell", "tap_cell"))
        return int(total - physical)

    # STEP LOGS
    # Wall time is the sum over the flow's steps, and the peak the largest of any one step.
    def steps(self):
        if not self.logs.is_dir():
            raise ReportError(self.logs, "missing")
        for step in REQUIRED_STEPS:
            read_text(self.logs / f"{step}.log")
        unfinished = sorted(self.logs.glob("*.tmp.log"))
        if unfinished:
            raise ReportError(unfinished[0], "step did not finish")
        total = 0.0
        peak = 0
        for path in sorted(self.logs.glob("[0-9]_*.log")):
            times = [line for line in read_text(path).splitlines() if line.startswith("Elapsed time:")]
            if len(times) != 1:
                raise ReportError(path, f"{len(times)} lines of elapsed time, one expected")
            match = re.fullmatch(r"Elapsed time: ((?:\d+:)?\d+:\d+(?:\.\d+)?)\[h:\]min:sec\..*"
                                 r"Peak memory: (\d+)KB\.", times[0])
            if not match:
                raise ReportError(path, f"cannot parse line {times[0]!r}")
            seconds = 0.0
            for part in match.group(1).split(":"):
                seconds = seconds * 60 + float(part)
            total += seconds
            peak = max(peak, int(match.group(2)))
        return total, peak

    # EQUIVALENCE
    def equivalence(self):
        path = self.folder / "eq" / "report.json"
        try:
            report = json.loads(read_text(path))
        except json.JSONDecodeError as error:
            raise ReportError(path, f"not valid JSON ({error})")
        verdict = report.get("verdict")
        code = report.get("exit_code")
        if code is None:
            raise ReportError(path, "the check has not ended (no exit code)", "not ended")
        if not isinstance(code, int) or code not in EQ_EXIT_WORDS or not isinstance(verdict, str):
            raise ReportError(path, f"unknown verdict {verdict!r} with exit code {code!r}")
        if code in EQ_EXIT_VERDICTS and verdict != EQ_EXIT_VERDICTS[code]:
            raise ReportError(path, f"verdict {verdict!r} does not match exit code {code}")
        return EQ_EXIT_WORDS[code]

    # RESET CHECK
    def reset(self):
        path = self.folder / "gls" / "reset.log"
        lines = read_text(path).splitlines()
        status = [line.split(":", 1)[1].strip() for line in lines if line.strip().startswith("Exit status:")]
        if len(status) != 1 or not status[0].isdigit():
            raise ReportError(path, "no exit status")
        passed = status[0] == "0" and any(line.startswith("TEST PASSED") for line in lines)
        return "passed" if passed else "failed"


def slack_text(value):
    return f"{value:,.1f}"


def duration_text(seconds):
    seconds = round(seconds)
    hours, rest = divmod(seconds, 3600)
    minutes, seconds = divmod(rest, 60)
    if hours:
        return f"{hours} h {minutes} min {seconds} s"
    if minutes:
        return f"{minutes} min {seconds} s"
    return f"{seconds} s"


def row(layout, reset_blocks, errors):
    def cell(read):
        try:
            return read()
        except ReportError as error:
            errors.append(str(error))
            return error.cell

    def setup(corner):
        worst, total = layout.slack(corner, "setup")
        return f"{slack_text(worst)} / {slack_text(total)}"

    def times():
        total, peak = layout.steps()
        return duration_text(total), f"{peak / 1048576:.1f} GiB"

    run = cell(times)
    wall, memory = run if isinstance(run, tuple) else (run, run)
    if layout.name in reset_blocks:
        reset = cell(layout.reset)
    else:
        reset = "no bench"
    return [
        f"``{layout.name}``",
        cell(lambda: f"{layout.cells():,}"),
        cell(lambda: f"{layout.final_metric('finish__design__core__area'):,.0f}"),
        cell(lambda: setup("WC")),
        cell(lambda: slack_text(layout.slack("WC", "hold")[0])),
        cell(lambda: slack_text(layout.slack("BC", "setup")[0])),
        cell(lambda: slack_text(layout.slack("BC", "hold")[0])),
        cell(lambda: str(layout.corners()["drc"])),
        cell(lambda: str(layout.corners()["unrouted"])),
        cell(layout.equivalence),
        reset,
        wall,
        memory,
    ]


def main():
    parser = argparse.ArgumentParser(description="Layout table from the layout folders of one or more builds.")
    parser.add_argument("roots", nargs="*", type=Path, help="folders that hold one layout folder a block")
    parser.add_argument("--reset-blocks", required=True,
                        help="blocks that have a reset bench, separated by spaces")
    args = parser.parse_args()
    reset_blocks = set(args.reset_blocks.split())

    errors = []
    layouts = []
    if not args.roots:
        errors.append("no layout folder given")
    for root in args.roots:
        if not root.is_dir():
            errors.append(f"{root}: missing")
            continue
        folders = sorted(folder for folder in root.iterdir() if folder.is_dir())
        if not folders:
            errors.append(f"{root}: no layout folder")
        layouts += [Layout(folder) for folder in folders]

    # Layouts of one block from several builds are told apart by their build folder.
    counts = {}
    for layout in layouts:
        counts[layout.name] = counts.get(layout.name, 0) + 1

    rows = []
    for layout in layouts:
        cells = row(layout, reset_blocks, errors)
        if counts[layout.name] > 1:
            cells[0] += f" ({layout.folder.parent})"
        rows.append(cells)

    if rows:
        print(".. list-table::")
        print("   :header-rows: 1")
        print()
        for cells in [list(HEADER)] + rows:
            print(f"   * - {cells[0]}")
            for text in cells[1:]:
                print(f"     - {text}")

    for error in dict.fromkeys(errors):
        print(f"layout table: {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
