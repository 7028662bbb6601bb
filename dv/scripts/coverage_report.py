#!/usr/bin/env python3
"""Line and branch figures and cover point bins from merged Verilator coverage."""

import argparse
import re
import sys
from pathlib import Path

RTL_FILE = re.compile(r"^rtl/[^/]+\.(v|vh)$")
CODE_TYPES = ("line", "branch")
BIN_TYPES = ("covergroup", "user")
POINT_CLASSES = ("all", "line", "branch", "if", "else", "case", "elsif", "block",
                 "cond_then", "cond_else", "bin")


class ReportError(Exception):
    pass


# Code points of another block's RTL are left out, bins are kept
def in_block(point, prefix):
    return point.kind == "bin" or Path(point.file).name.startswith(prefix)


class Point:
    def __init__(self, fields):
        self.file = fields["f"]
        self.line = int(fields["l"])
        self.column = int(fields.get("n", "0"))
        self.kind = fields["t"]
        if self.kind in BIN_TYPES:
            self.comment = bin_name(fields)
            self.kind = "bin"
        else:
            self.comment = fields.get("o", "")
        self.span = fields.get("S", str(self.line))
        self.count = 0
        self.waiver = None
        self.runs = []

    # Parameterized copies of a module carry their own page and hierarchy, so
    # the source position alone names a code point.
    def key(self):
        return (self.file, self.line, self.column, self.kind, self.comment)

    def label(self):
        if self.kind == "bin":
            return self.comment
        return f"{self.kind} {self.comment} (lines {self.span}, column {self.column})"

    # A bin is named covergroup.coverpoint.bin
    def cover_point(self):
        return self.comment.rsplit(".", 1)[0]

    def bin(self):
        return self.comment.rsplit(".", 1)[1]


# Verilator names a covergroup of a class __vlAnonCG_<name>. A cover property
# is named by its hierarchy, which becomes cover_property.<hierarchy>.<label>.
def bin_name(fields):
    if fields["t"] == "user":
        return f"cover_property.{fields.get('h', '')}.{fields.get('o', '')}"
    name = fields.get("h", "")
    name = re.sub(r"^__vlAnonCG_", "", name)
    if name.count(".") < 2:
        raise ReportError(f"covergroup bin '{name}' is not named covergroup.coverpoint.bin")
    return name


# Coverage file
def parse_key(text, where):
    fields = {}
    for item in text.split("\x01"):
        if not item:
            continue
        if "\x02" not in item:
            raise ReportError(f"{where}: field without a value: {item!r}")
        name, value = item.split("\x02", 1)
        fields[name] = value
    for name in ("f", "l", "t"):
        if name not in fields:
            raise ReportError(f"{where}: point without '{name}'")
    if not fields["l"].isdigit():
        raise ReportError(f"{where}: line '{fields['l']}' is not a number")
    return fields


def read_points(path):
    entry = re.compile(r"^C '(.*)' (\d+)$")
    points = {}
    header_seen = False
    with open(path, encoding="utf-8", errors="strict") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            where = f"{path}:{number}"
            if text.startswith("# SystemC::Coverage"):
                header_seen = True
                continue
            match = entry.match(text)
            if not match:
                raise ReportError(f"{where}: unparsed line: {text[:120]!r}")
            fields = parse_key(match.group(1), where)
            if fields["t"] in CODE_TYPES:
                if not RTL_FILE.match(fields["f"]):
                    continue
            elif fields["t"] not in BIN_TYPES:
                raise ReportError(f"{where}: point type '{fields['t']}' is not expected")
            try:
                point = Point(fields)
            except ReportError as error:
                raise ReportError(f"{where}: {error}") from None
            merged = points.setdefault(point.key(), point)
            merged.count += int(match.group(2))
    if not header_seen:
        raise ReportError(f"{path}: no coverage header")
    return list(points.values())


# Waivers
class Waiver:
    def __init__(self, file, where, classes, reason, origin):
        self.file = file
        self.classes = classes
        self.reason = reason
        self.origin = origin
        self.first = self.last = None
        self.pattern = None
        self.matched = 0
        if where.startswith("/") and where.endswith("/") and len(where) > 2:
            self.pattern = re.compile(where[1:-1])
        else:
            match = re.match(r"^(\d+)(?:-(\d+))?$", where)
            if not match:
                raise ReportError(f"{origin}: '{where}' is neither N, N-M nor /regex/")
            self.first = int(match.group(1))
            self.last = int(match.group(2) or match.group(1))
            if self.last < self.first:
                raise ReportError(f"{origin}: range {where} runs backwards")

    def applies(self, point, source):
        if point.file != self.file:
            return False
        if "all" not in self.classes and point.kind not in self.classes \
                and point.comment not in self.classes:
            return False
        if self.pattern is None:
            return self.first <= point.line <= self.last
        # A bin is matched by its name, a code point by its source line.
        if point.kind == "bin":
            return bool(self.pattern.search(point.comment))
        lines = source.get(point.file, [])
        return point.line <= len(lines) and bool(self.pattern.search(lines[point.line - 1]))


def read_waivers(path):
    waivers = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            origin = f"{path}:{number}"
            parts = text.split(None, 3)
            if len(parts) < 4 or len(parts[3].split()) < 3:
                raise ReportError(f"{origin}: needs file, lines, points and a reason")
            file, where, classes, reason = parts
            classes = classes.split(",")
            for name in classes:
                if name not in POINT_CLASSES:
                    raise ReportError(f"{origin}: unknown point class '{name}'")
            if not Path(file).is_file():
                raise ReportError(f"{origin}: {file} does not exist")
            if classes != ["bin"] and not RTL_FILE.match(file):
                raise ReportError(f"{origin}: code points can be waived in rtl/ only")
            waivers.append(Waiver(file, where, classes, reason, origin))
    return waivers


# Cover point list: one covergroup.coverpoint a line, # comments
def read_cover_points(path):
    names = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.split("#", 1)[0].strip()
            if not text:
                continue
            if not re.match(r"^\w+\.\w+$", text):
                raise ReportError(f"{path}:{number}: '{text}' is not covergroup.coverpoint")
            names.append(text)
    if not names:
        raise ReportError(f"{path}: lists no cover point")
    return names


# Figures
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def tally(points):
    figures = {}
    for kind in CODE_TYPES + ("bin",):
        counted = [p for p in points if p.kind == kind and p.waiver is None]
        figures[kind] = (sum(1 for p in counted if p.count > 0), len(counted))
    figures["waived"] = sum(1 for p in points if p.waiver is not None)
    return figures


def format_row(name, figures):
    line_hit, line_total = figures["line"]
    branch_hit, branch_total = figures["branch"]
    return (f"{name:<24} {line_hit:>5} /{line_total:>5} {percent(line_hit, line_total):6.1f} %"
            f"   {branch_hit:>5} /{branch_total:>5} {percent(branch_hit, branch_total):6.1f} %"
            f"   {figures['waived']:>6}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("coverage", help="merged coverage .dat")
    parser.add_argument("--waivers", required=True, nargs="+", help="waiver files")
    parser.add_argument("--rtl-list", required=True, help="file list of the shipped RTL")
    parser.add_argument("--prefix", default="",
                        help="name prefix of the block's RTL files; others are not counted")
    parser.add_argument("--out", required=True, help="report directory")
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    parser.add_argument("--cover-points", nargs="*", default=[],
                        help="cover points of the test plan, covergroup.coverpoint")
    parser.add_argument("--cover-point-list", action="append", default=[],
                        help="file of cover points of the test plan, one a line")
    parser.add_argument("--runs", nargs="*", default=[],
                        help="coverage .dat of each run, to name the runs that hit a bin")
    args = parser.parse_args()

    try:
        points = [p for p in read_points(args.coverage) if in_block(p, args.prefix)]
        waivers = [w for path in args.waivers for w in read_waivers(path)]
        cover_points = list(args.cover_points)
        for path in args.cover_point_list:
            cover_points += read_cover_points(path)
        bin_runs = {}
        for path in args.runs:
            for point in read_points(path):
                if point.kind == "bin" and point.count > 0:
                    bin_runs.setdefault(point.key(), []).append(Path(path).stem)
        shipped = [name for name in Path(args.rtl_list).read_text().split()
                   if RTL_FILE.match(name) and Path(name).name.startswith(args.prefix)]
        source = {}
        for name in {p.file for p in points} | {w.file for w in waivers}:
            source[name] = Path(name).read_text().splitlines()
    except (OSError, ReportError, UnicodeDecodeError, ValueError, re.error) as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 2

    problems = []
    code = [p for p in points if p.kind != "bin"]
    bins = [p for p in points if p.kind == "bin"]

    # A shipped file with procedural code but no points was left out of the builds
    files = sorted({p.file for p in code})
    for name in shipped:
        if name not in files and re.search(r"^\s*always\b", Path(name).read_text(), re.M):
            problems.append(f"{name} has no coverage points")

    # Waivers
    for point in points:
        for waiver in waivers:
            if waiver.applies(point, source):
                point.waiver = waiver
                waiver.matched += 1
                break
    for waiver in waivers:
        if waiver.matched == 0:
            problems.append(f"{waiver.origin}: waiver matches no point")
    for point in points:
        if point.waiver is not None and point.count > 0:
            problems.append(f"{point.waiver.origin}: waived point is hit {point.count} times,"
                            f" {point.file}:{point.line} {point.label()}")

    # Figures
    rows = [f"{'file':<24} {'line points':^22}   {'branch points':^22}   {'waived':>6}"]
    for name in files:
        rows.append(format_row(name, tally([p for p in code if p.file == name])))
    total = tally(code)
    rows.append(format_row("total", total))
    rows.append(format_row("total of .v files", tally([p for p in code if p.file.endswith(".v")])))
    summary = "\n".join(rows)

    # Gaps
    gaps = []
    for name in files:
        missed = sorted((p for p in code if p.file == name and p.count == 0 and p.waiver is None),
                        key=lambda p: (p.line, p.column, p.kind))
        if not missed:
            continue
        gaps.append(f"{name} ({len(missed)} points)")
        for point in missed:
            text = source[name][point.line - 1].strip() if point.line <= len(source[name]) else ""
            gaps.append(f"  {point.line:>4}  {point.label():<48} {text[:70]}")
    waived = [f"{p.file}:{p.line} {p.label()}  [{p.waiver.origin}] {p.waiver.reason}"
              for p in sorted((p for p in points if p.waiver is not None), key=Point.key)]

    # Cover points, bin by bin
    for point in bins:
        point.runs = sorted(bin_runs.get(point.key(), []))
        if args.runs and point.count > 0 and not point.runs:
            problems.append(f"bin {point.comment} is hit in the merged data but in no run")
    if not bins:
        problems.append("the coverage data holds no cover point bins")
    names = sorted({p.cover_point() for p in bins})
    for name in cover_points:
        if name not in names:
            problems.append(f"cover point {name} of the test plan is not in the coverage data")
    unhit = [p for p in bins if p.count == 0 and p.waiver is None]
    bin_rows = []
    bin_lines = []
    for name in names:
        members = sorted((p for p in bins if p.cover_point() == name), key=lambda p: p.line)
        counted = [p for p in members if p.waiver is None]
        hit = sum(1 for p in counted if p.count > 0)
        waived_count = len(members) - len(counted)
        title = (f"{name}: {hit} of {len(counted)} bins hit"
                 + (f", {waived_count} waived" if waived_count else ""))
        bin_rows.append(title)
        bin_lines.append(title)
        for point in members:
            runs = [run.removeprefix("top_") for run in point.runs]
            if point.waiver is not None:
                note = short = f"waived: {point.waiver.reason}"
            elif point.count == 0:
                note = short = "NOT HIT"
            else:
                note = " ".join(runs)
                short = " ".join(runs[:4]) + (f" and {len(runs) - 4} more" if len(runs) > 4 else "")
            bin_rows.append(f"  {point.bin():<28} {point.count:>9}  {note}")
            bin_lines.append(f"  {point.bin():<28} {point.count:>9}  {short}")

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "summary.txt").write_text(summary + "\n")
    (out / "uncovered.txt").write_text("\n".join(gaps) + "\n")
    (out / "waived.txt").write_text("\n".join(waived) + "\n")
    (out / "cover_points.txt").write_text("\n".join(bin_rows) + "\n")

    print(summary)
    print(f"{len(waivers)} waivers, {total['waived']} points waived ({out / 'waived.txt'})")
    if gaps:
        print(f"uncovered points ({out / 'uncovered.txt'}):")
        print("\n".join(gaps))
    bin_hit, bin_total = tally(bins)["bin"]
    print(f"cover points of the test plan, bin, hits and the runs that hit it"
          f" ({out / 'cover_points.txt'}):")
    print("\n".join(bin_lines))
    print(f"cover point bins: {bin_hit} of {bin_total} hit,"
          f" {sum(1 for p in bins if p.waiver)} waived")
    for point in unhit:
        problems.append(f"bin {point.comment} is not hit and not waived")

    line_figure = percent(*total["line"])
    branch_figure = percent(*total["branch"])
    if line_figure < args.min_line:
        problems.append(f"line coverage {line_figure:.1f} % is under {args.min_line:g} %")
    if branch_figure < args.min_branch:
        problems.append(f"branch coverage {branch_figure:.1f} % is under {args.min_branch:g} %")
    for problem in problems:
        print(f"coverage: {problem}", file=sys.stderr)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
