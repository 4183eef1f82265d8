#!/usr/bin/env python3

import argparse
import fnmatch
import os
import re
import subprocess
import sys
from collections import defaultdict

KEY_SEP = "\x01"
VALUE_SEP = "\x02"
POINT_KINDS = ("line", "if", "elsif", "else", "case", "cond")


class ReportError(Exception):
    pass


# COVERAGE FILES
def parse_point(key):
    fields = {}
    for item in key.split(KEY_SEP):
        if not item:
            continue
        name, sep, value = item.partition(VALUE_SEP)
        if not sep:
            raise ReportError(f"malformed coverage key {key!r}")
        fields[name] = value
    for name in ("f", "l", "t"):
        if name not in fields:
            raise ReportError(f"coverage key without field {name}: {key!r}")
    return fields


# Line and branch points lose their hierarchy, so that every instance of a module and
# every bench add to the same point.
def read_dat(path, merged):
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise ReportError(f"{path}: not a coverage file")
        for number, text in enumerate(handle, start=2):
            text = text.rstrip("\n")
            if not text:
                continue
            match = pattern.match(text)
            if not match:
                raise ReportError(f"{path}:{number}: cannot parse {text[:80]!r}")
            items = [item for item in match.group(1).split(KEY_SEP) if item]
            if ("t" + VALUE_SEP + "line") in items or ("t" + VALUE_SEP + "branch") in items:
                items = [item for item in items if not item.startswith("h" + VALUE_SEP)]
            key = KEY_SEP + KEY_SEP.join(items)
            merged[key] += int(match.group(2))


def write_dat(path, points):
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key in sorted(points):
            handle.write(f"C '{key}' {points[key]}\n")


def is_rtl(path):
    return path.startswith("rtl/") and not path.startswith("rtl/macros/")


def read_info(path):
    lines = defaultdict(dict)
    current = None
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            text = text.strip()
            if text.startswith("SF:"):
                current = text[3:]
            elif text.startswith("DA:"):
                if current is None:
                    raise ReportError(f"{path}: DA record outside a file")
                line, count = text[3:].split(",")[:2]
                lines[current][int(line)] = max(lines[current].get(int(line), 0), int(count))
            elif text == "end_of_record":
                current = None
    return lines


# EXCLUSIONS
# An entry is a block of fields: file (a glob), lines (a regex for the first line, and
# optionally ' .. ' and a regex for the last), points (kinds, all by default) and reason.
# Indented lines continue the field above.
def read_exclusions(path):
    entries = []
    entry = None
    field = None
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            stripped = text.strip()
            if not stripped or stripped.startswith("#"):
                field = None
                continue
            if text[0] in " \t":
                if field is None:
                    raise ReportError(f"{path}:{number}: continuation line without a field")
                entry[field] += " " + stripped
                continue
            name, sep, value = stripped.partition(":")
            if not sep:
                raise ReportError(f"{path}:{number}: expected 'name: value'")
            name = name.strip()
            value = value.strip()
            if name == "file":
                entry = {"file": value, "where": f"{path}:{number}"}
                entries.append(entry)
            elif entry is None:
                raise ReportError(f"{path}:{number}: '{name}' before any 'file'")
            elif name in ("lines", "points", "reason") and name not in entry:
                entry[name] = value
            else:
                raise ReportError(f"{path}:{number}: unknown or repeated field '{name}'")
            field = name
    for entry in entries:
        for name in ("lines", "reason"):
            if not entry.get(name):
                raise ReportError(f"{entry['where']}: exclusion without '{name}'")
        kinds = entry.get("points", " ".join(POINT_KINDS)).split()
        unknown = [kind for kind in kinds if kind not in POINT_KINDS]
        if unknown:
            raise ReportError(f"{entry['where']}: unknown point kind {unknown[0]}")
        entry["points"] = set(kinds)
    return entries


# One line range per match of the first regex.
def resolve_exclusion(entry, sources):
    files = sorted(name for name in sources if fnmatch.fnmatch(name, entry["file"]))
    if not files:
        raise ReportError(f"{entry['where']}: no RTL file matches {entry['file']}")
    first, _, last = entry["lines"].partition(" .. ")
    first_re = re.compile(first)
    last_re = re.compile(last) if last else None
    ranges = []
    for name in files:
        text = sources[name]
        for index, line in enumerate(text):
            if not first_re.search(line):
                continue
            end = index
            if last_re is not None:
                end = next((n for n in range(index, len(text)) if last_re.search(text[n])), None)
                if end is None:
                    raise ReportError(f"{entry['where']}: no end line after {name}:{index + 1}")
            ranges.append((name, index + 1, end + 1))
    if not ranges:
        raise ReportError(f"{entry['where']}: '{first}' matches no line of {entry['file']}")
    return ranges


# FIGURES
class Tally:
    def __init__(self):
        self.lines_hit = 0
        self.lines = 0
        self.branches_hit = 0
        self.branches = 0

    def add(self, other):
        self.lines_hit += other.lines_hit
        self.lines += other.lines
        self.branches_hit += other.branches_hit
        self.branches += other.branches


def rtl_sources():
    names = set()
    for root, _, files in os.walk("rtl"):
        for name in files:
            path = os.path.join(root, name)
            if path.endswith(".sv") and is_rtl(path):
                names.add(path)
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else parts[0]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--known", required=True)
    args = parser.parse_args()
    build = args.build
    problems = []

    # CASE RESULTS
    results = {}
    result_dir = os.path.join(build, "results")
    if os.path.isdir(result_dir):
        for name in sorted(os.listdir(result_dir)):
            with open(os.path.join(result_dir, name), encoding="utf-8") as handle:
                results[name] = handle.read().strip()
    cases_by_unit = defaultdict(list)
    for name, result in results.items():
        cases_by_unit[name.split("-")[0]].append((name, result))
    for unit in args.units:
        ran = [name for name, result in cases_by_unit[unit] if result != "skip"]
        if not ran:
            problems.append(f"unit {unit}: no case ran")
    # A known failure still fails its case, and its unit is measured without it.
    known = set()
    with open(args.known, encoding="utf-8") as handle:
        for text in handle:
            if text.strip():
                known.add(text.split()[0])
    failed = [name for name, result in results.items() if result == "fail" and name not in known]
    known_failed = [name for name, result in results.items() if result == "fail" and name in known]
    if failed:
        problems.append("failed cases: " + " ".join(failed))

    # MERGE
    merged = defaultdict(int)
    dat_dir = os.path.join(build, "dat")
    dat_files = sorted(os.listdir(dat_dir)) if os.path.isdir(dat_dir) else []
    for name in dat_files:
        read_dat(os.path.join(dat_dir, name), merged)
    if not merged:
        raise ReportError("no coverage data")
    write_dat(os.path.join(build, "all.dat"), merged)
    rtl_points = {}
    parsed = {}
    user_points = defaultdict(list)
    for key, count in merged.items():
        fields = parse_point(key)
        if fields["t"] in ("line", "branch"):
            if is_rtl(fields["f"]):
                rtl_points[key] = count
                parsed[key] = fields
        elif fields["t"] != "toggle":
            group = fields.get("page", fields["t"]).split("/", 1)[-1]
            label = fields.get("h") or fields.get("o") or f"{fields['f']}:{fields['l']}"
            user_points[(fields["f"], group)].append((label, count))
    rtl_dat = os.path.join(build, "rtl.dat")
    rtl_info = os.path.join(build, "rtl.info")
    write_dat(rtl_dat, rtl_points)
    subprocess.run(["verilator_coverage", "--write-info", rtl_info, rtl_dat], check=True)
    annotated = os.path.join(build, "annotated")
    subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-all",
                    "--annotate-min", "1", rtl_dat], check=True, stdout=subprocess.DEVNULL)
    line_counts = read_info(rtl_info)

    # BRANCH POINTS
    # Every point other than a plain block is an arm: if, elsif and else arms, case items
    # and the two sides of a conditional operator.
    branches = defaultdict(dict)
    for key, fields in parsed.items():
        comment = fields.get("o", "block")
        if fields["t"] == "branch" or comment != "block":
            kind = "cond" if comment.startswith("cond") else comment
            ident = (int(fields["l"]), int(fields.get("n", 0)), kind)
            branches[fields["f"]][ident] = branches[fields["f"]].get(ident, 0) + rtl_points[key]

    # EXCLUSIONS
    # Entries are matched against every RTL file, so that a stale one fails even while its
    # file has no data.
    files = sorted(set(line_counts) | set(branches))
    sources = {}
    for name in sorted(rtl_sources() | set(files)):
        with open(name, encoding="utf-8") as handle:
            sources[name] = handle.read().split("\n")
    excluded_lines = defaultdict(dict)
    excluded_branches = defaultdict(dict)
    exclusion_log = []
    for entry in read_exclusions(args.exclude):
        lines_out = 0
        branches_out = 0
        ranges = resolve_exclusion(entry, sources)
        entry["measured"] = any(name in files for name, _, _ in ranges)
        for name, first, last in ranges:
            if "line" in entry["points"]:
                for line in range(first, last + 1):
                    if line in line_counts.get(name, {}) and line not in excluded_lines[name]:
                        excluded_lines[name][line] = entry
                        lines_out += 1
            for ident in branches.get(name, {}):
                line, _, kind = ident
                if first <= line <= last and kind in entry["points"]:
                    if ident not in excluded_branches[name]:
                        excluded_branches[name][ident] = entry
                        branches_out += 1
        exclusion_log.append((entry, lines_out, branches_out))

    # TABLES
    per_file = {}
    missed = []
    for name in files:
        tally = Tally()
        for line, count in sorted(line_counts[name].items()):
            if line in excluded_lines[name]:
                continue
            tally.lines += 1
            if count:
                tally.lines_hit += 1
            else:
                missed.append((name, line, "line", sources[name][line - 1].strip()))
        for ident, count in sorted(branches[name].items()):
            if ident in excluded_branches[name]:
                continue
            tally.branches += 1
            if count:
                tally.branches_hit += 1
            else:
                line, _, comment = ident
                missed.append((name, line, comment, sources[name][line - 1].strip()))
        per_file[name] = tally

    per_unit = defaultdict(Tally)
    total = Tally()
    for name, tally in per_file.items():
        per_unit[unit_of(name)].add(tally)
        total.add(tally)

    # Modules without a point hold only instances and continuous assignments, or were
    # built by no case that passed.
    pointless = []
    module_re = re.compile(r"^\s*module\s+\w+", re.MULTILINE)
    for name in sorted(rtl_sources()):
        if name not in per_file:
            with open(name, encoding="utf-8") as handle:
                if module_re.search(handle.read()):
                    pointless.append(name)

    out = []
    out.append(f"Line and branch coverage of rtl/ (target {args.target:g}% each)")
    out.append("")
    header = f"{'unit':<10} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}  {'target':>6}  result"
    out.append(header)
    out.append("-" * len(header))
    for unit in sorted(per_unit):
        tally = per_unit[unit]
        line_pct = percent(tally.lines_hit, tally.lines)
        branch_pct = percent(tally.branches_hit, tally.branches)
        met = line_pct >= args.target and branch_pct >= args.target
        verdict = "met" if met else "NOT MET"
        failed_here = [name for name, _ in cases_by_unit.get(unit, []) if name in failed]
        if failed_here:
            verdict = f"NOT MEASURED ({len(failed_here)} cases failed)"
        if not met or failed_here:
            problems.append(f"unit {unit}: {verdict}")
        out.append(f"{unit:<10} {tally.lines_hit:>7}/{tally.lines:<7} {line_pct:>6.1f} "
                   f"{tally.branches_hit:>7}/{tally.branches:<7} {branch_pct:>6.1f}  "
                   f"{args.target:>5g}%  {verdict}")
    out.append("-" * len(header))
    line_pct = percent(total.lines_hit, total.lines)
    branch_pct = percent(total.branches_hit, total.branches)
    met = line_pct >= args.target and branch_pct >= args.target
    verdict = "met" if met else "NOT MET"
    if failed:
        verdict = "NOT MEASURED"
    if not met or failed:
        problems.append(f"total: {verdict}")
    out.append(f"{'total':<10} {total.lines_hit:>7}/{total.lines:<7} {line_pct:>6.1f} "
               f"{total.branches_hit:>7}/{total.branches:<7} {branch_pct:>6.1f}  "
               f"{args.target:>5g}%  {verdict}")
    out.append("")
    if pointless:
        out.append("Modules without points (structural only, or built by no passing case)")
        out.extend(f"  {name}" for name in pointless)
        out.append("")

    out.append("Cases")
    for unit in args.units:
        entries = cases_by_unit.get(unit, [])
        counts = defaultdict(int)
        for _, result in entries:
            counts[result] += 1
        summary = ", ".join(f"{counts[kind]} {kind}" for kind in ("pass", "fail", "skip") if counts[kind])
        out.append(f"  {unit:<10} {summary or 'none ran'}")
    for name in known_failed:
        out.append(f"  known failure, not measured: {name}")
    out.append("")

    out.append("Cover points")
    if not user_points:
        out.append("  none in the benches that ran")
    missed_bins = []
    for (name, group), bins in sorted(user_points.items()):
        hit = sum(1 for _, count in bins if count)
        out.append(f"  {group} ({name}): {hit} of {len(bins)} bins hit")
        for label, count in sorted(bins):
            out.append(f"    {'hit   ' if count else 'MISSED'} {label} ({count})")
            if not count:
                missed_bins.append(f"{group} {label}")
    if missed_bins:
        out.append("  Missed bins")
        out.extend(f"    {label}" for label in missed_bins)
    out.append("")

    out.append("Exclusions")
    for entry, lines_out, branches_out in exclusion_log:
        out.append(f"  {entry['file']}: {entry['lines']}")
        if not entry["measured"]:
            out.append(f"    no data for these files: {entry['reason']}")
        elif lines_out + branches_out == 0:
            out.append(f"    CHECK, takes out no point in this run: {entry['reason']}")
        else:
            out.append(f"    {lines_out} lines, {branches_out} branches: {entry['reason']}")
    out.append("")

    times = read_times(build)
    if times:
        out.extend(times)
        out.append("")

    if problems:
        out.append("Problems")
        out.extend(f"  {problem}" for problem in problems)
        out.append("")

    summary = "\n".join(out)
    with open(os.path.join(build, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write(summary)
    with open(os.path.join(build, "files.txt"), "w", encoding="utf-8") as handle:
        for name in files:
            tally = per_file[name]
            handle.write(f"{name:<45} lines {tally.lines_hit:>6}/{tally.lines:<6} "
                         f"{percent(tally.lines_hit, tally.lines):6.1f}  branches "
                         f"{tally.branches_hit:>6}/{tally.branches:<6} "
                         f"{percent(tally.branches_hit, tally.branches):6.1f}\n")
    with open(os.path.join(build, "missed.txt"), "w", encoding="utf-8") as handle:
        for name, line, kind, text in missed:
            handle.write(f"{name}:{line}: {kind}: {text}\n")
    print(summary)
    print(f"Per file: {build}/files.txt, not hit: {build}/missed.txt, annotated sources: {annotated}")
    return 1 if problems else 0


def read_times(build):
    times_dir = os.path.join(build, "times")
    if not os.path.isdir(times_dir):
        return []
    lines = ["Wall time (s)"]
    builds = 0
    runs = 0
    for name in sorted(os.listdir(times_dir)):
        with open(os.path.join(times_dir, name), encoding="utf-8") as handle:
            seconds = int(handle.read().strip() or 0)
        if name.startswith("build-"):
            builds += seconds
            lines.append(f"  build {name[6:]:<24} {seconds:>6}")
        else:
            runs += seconds
    lines.append(f"  all builds {builds:>24}")
    lines.append(f"  all case runs {runs:>21}")
    wall = os.path.join(build, "wall_seconds")
    if os.path.exists(wall):
        with open(wall, encoding="utf-8") as handle:
            lines.append(f"  make coverage, builds and runs {handle.read().strip():>5}")
    lines.extend(read_cpu(build))
    return lines


# Each file holds one line per timed command: peak memory in kB, user and system seconds.
def read_cpu(build):
    cpu_dir = os.path.join(build, "cpu")
    if not os.path.isdir(cpu_dir):
        return []
    builds = 0.0
    runs = 0.0
    peak = 0
    for name in sorted(os.listdir(cpu_dir)):
        with open(os.path.join(cpu_dir, name), encoding="utf-8") as handle:
            for text in handle:
                fields = text.split()
                if len(fields) != 3:
                    continue
                seconds = float(fields[1]) + float(fields[2])
                if name.startswith("build-"):
                    builds += seconds
                    peak = max(peak, int(fields[0]))
                else:
                    runs += seconds
    return [
        "CPU time (s)",
        f"  all builds {builds:>24.0f}",
        f"  all case runs {runs:>21.0f}",
        f"  largest build process {peak / 1048576:>13.1f} GB",
    ]


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError, ValueError, subprocess.CalledProcessError) as error:
        print(f"coverage report: {error}", file=sys.stderr)
        sys.exit(2)
