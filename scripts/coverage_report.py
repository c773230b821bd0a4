#!/usr/bin/env python3
"""Coverage report of rtl/ from merged simulator coverage data."""

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

RTL_ROOT = "rtl/"
BRANCH_LINE_KINDS = {"if", "else", "elsif", "case"}
LOWEST_SHOWN = 10


class ReportError(Exception):
    pass


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--results", required=True, help="folder of per-test results")
    parser.add_argument("--data-dir", required=True, help="folder of per-test data files")
    parser.add_argument("--tests", required=True, help="names of the tests that were run")
    parser.add_argument("--known-issues", default="")
    parser.add_argument("--min", type=float, default=90.0, help="minimum line and branch percent")
    parser.add_argument("--annotated", default="", help="folder of annotated sources")
    parser.add_argument("--build-root", required=True, help="folder of the coverage builds")
    parser.add_argument("--out", required=True)
    return parser.parse_args()


def parse_point(text, number):
    """Split one record of the coverage data into its fields and count."""
    match = re.match(r"^C '(.*)' (\d+)\s*$", text)
    if not match:
        raise ReportError(f"coverage data line {number} not understood: {text[:80]!r}")
    fields = {}
    for item in match.group(1).split("\x01")[1:]:
        key, sep, value = item.partition("\x02")
        if not sep:
            raise ReportError(f"coverage data line {number} has a field without a value")
        fields[key] = value
    for key in ("f", "l", "t"):
        if key not in fields:
            raise ReportError(f"coverage data line {number} has no '{key}' field")
    return fields, int(match.group(2))


def parse_lines(spec, first):
    """Expand an S field such as 12,14-16 into line numbers."""
    lines = set()
    for part in filter(None, (spec or str(first)).split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_data(path):
    """Return the points of the data file, summed over instances and builds."""
    points = {}
    data_path = Path(path)
    if not data_path.is_file():
        raise ReportError(f"no coverage data at {path}")
    for number, text in enumerate(data_path.read_text(errors="replace").splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields, count = parse_point(text, number)
        kind = fields["t"]
        if kind == "covergroup":
            hier = fields.get("h", "")
            bin_name = fields.get("bin", "")
            owner = hier[: -(len(bin_name) + 1)] if hier.endswith("." + bin_name) else hier
            point_name = owner.split(".")[-1]
            group = fields.get("page", "").split("/", 1)[-1].replace("__vlAnonCG_", "")
            key = (kind, fields["f"], group, point_name, bin_name, "cross" in fields)
        elif kind == "user":
            key = (kind, fields["f"], int(fields["l"]), fields.get("o", ""))
        else:
            key = (kind, fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        if key not in points:
            # A point without S (an implied else) has no source lines of its own
            lines = parse_lines(fields["S"], fields["l"]) if "S" in fields else set()
            points[key] = {"count": 0, "lines": lines}
        points[key]["count"] += count
    if not points:
        raise ReportError(f"{path} holds no coverage points")
    return points


class Exclusion:
    def __init__(self, number, pattern, selector, reason):
        self.number = number
        self.pattern = pattern
        self.selector = selector
        self.reason = reason
        self.used = 0
        self.ranges = []
        self.regex = None
        self.macro = None
        self.function = None
        if selector == "file":
            pass
        elif selector.startswith("function:"):
            self.function = selector.split(":", 1)[1]
            if not re.fullmatch(r"\w+", self.function):
                raise ReportError(f"exclusion line {number}: bad function name {self.function!r}")
        elif selector.startswith("ifndef:"):
            self.macro = selector.split(":", 1)[1]
            if not re.fullmatch(r"\w+", self.macro):
                raise ReportError(f"exclusion line {number}: bad macro name {self.macro!r}")
        elif len(selector) > 2 and selector.startswith("/") and selector.endswith("/"):
            try:
                self.regex = re.compile(selector[1:-1])
            except re.error as error:
                raise ReportError(f"exclusion line {number}: bad pattern ({error})") from error
        elif re.fullmatch(r"\d+(-\d+)?", selector):
            low, _, high = selector.partition("-")
            self.ranges = [(int(low), int(high or low))]
        else:
            raise ReportError(f"exclusion line {number}: selector {selector!r} not understood")

    def matches(self, source, path, line):
        if not fnmatch.fnmatch(path, self.pattern):
            return False
        if self.selector == "file":
            return True
        if self.ranges:
            return any(low <= line <= high for low, high in self.ranges)
        if self.regex:
            return bool(self.regex.search(source.text(path, line)))
        if self.function:
            return line in source.function_lines(path, self.function)
        return line in source.ifndef_lines(path, self.macro)


def read_exclusions(path):
    exclusions = []
    exclusion_path = Path(path)
    if not exclusion_path.is_file():
        raise ReportError(f"exclusion list {path} not found")
    for number, text in enumerate(exclusion_path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        if len(parts) < 3 or len(parts[2].split()) < 3:
            raise ReportError(f"exclusion line {number} needs a file, a selector and a reason")
        exclusions.append(Exclusion(number, parts[0], parts[1], parts[2]))
    return exclusions


class Sources:
    """Source text and `ifndef regions of the files named by the data."""

    def __init__(self):
        self.cache = {}
        self.regions = {}

    def lines(self, path):
        if path not in self.cache:
            file_path = Path(path)
            self.cache[path] = file_path.read_text(errors="replace").splitlines() if file_path.is_file() else None
        return self.cache[path]

    def text(self, path, line):
        lines = self.lines(path)
        if lines is None or not 0 < line <= len(lines):
            return ""
        return lines[line - 1]

    def function_lines(self, path, name):
        key = ("function", path, name)
        if key not in self.regions:
            inside = set()
            start = None
            for number, text in enumerate(self.lines(path) or [], 1):
                if start is None and re.search(rf"\bfunction\b.*\b{name}\s*\(", text):
                    start = number
                if start is not None:
                    inside.add(number)
                    if re.search(r"\bendfunction\b", text):
                        start = None
            self.regions[key] = inside
        return self.regions[key]

    def ifndef_lines(self, path, macro):
        key = (path, macro)
        if key not in self.regions:
            inside = set()
            stack = []
            for number, text in enumerate(self.lines(path) or [], 1):
                directive = re.match(r"\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", text)
                if directive:
                    word, name = directive.groups()
                    if word in ("ifdef", "ifndef"):
                        stack.append(word == "ifndef" and name == macro)
                    elif word in ("else", "elsif") and stack:
                        stack[-1] = False
                    elif word == "endif" and stack:
                        stack.pop()
                    continue
                if any(stack):
                    inside.add(number)
            self.regions[key] = inside
        return self.regions[key]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def format_ratio(hit, total):
    if not total:
        return "      -        "
    return f"{percent(hit, total):6.1f}% {hit:4d}/{total:<4d}"


def rtl_module_files():
    return sorted(
        str(path)
        for path in Path(RTL_ROOT).rglob("*.sv")
        if re.search(r"^\s*module\s+\w+", path.read_text(errors="replace"), re.MULTILINE)
    )


def test_results(args):
    """Return (name, result, known reason, data present) for each test."""
    known = {}
    if args.known_issues and Path(args.known_issues).is_file():
        for text in Path(args.known_issues).read_text().splitlines():
            parts = text.split(None, 1)
            if parts and not parts[0].startswith("#"):
                known[parts[0]] = parts[1] if len(parts) > 1 else ""
    rows = []
    for name in args.tests.split():
        result_path = Path(args.results) / name
        result = result_path.read_text().strip() if result_path.is_file() else "FAIL no result"
        has_data = (Path(args.data_dir) / f"{name}.dat").is_file()
        rows.append((name, result, known.get(name), has_data))
    return rows


def main():
    args = parse_args()
    errors = []
    report = []

    def emit(text=""):
        report.append(text)
        print(text, flush=True)

    # Read the inputs
    print("coverage: reading exclusions and data", flush=True)
    exclusions = read_exclusions(args.exclusions)
    points = read_data(args.data)
    sources = Sources()

    # Check the tests
    tests = test_results(args)
    emit("Tests")
    failed = 0
    for name, result, known, has_data in tests:
        note = "" if has_data else "  (no coverage data)"
        if known is not None:
            note += f"  (known issue: {known})"
        emit(f"  {name:30s} {result}{note}")
        if not has_data:
            errors.append(f"test {name} wrote no coverage data ({result})")
        if result != "PASS" and known is None:
            failed += 1
    emit(f"  {len(tests)} tests, {failed} failed; failed tests still count toward coverage")

    # Sort the RTL points into lines and branches
    line_points = defaultdict(dict)
    branch_points = defaultdict(dict)
    user_points = []
    bins = []
    excluded = defaultdict(int)
    for key, point in sorted(points.items(), key=lambda item: str(item[0])):
        kind, path = key[0], key[1]
        if kind == "covergroup":
            bins.append((key, point["count"]))
            continue
        if kind == "user":
            user_points.append((key, point["count"]))
            continue
        if not path.startswith(RTL_ROOT):
            continue
        if kind not in ("line", "branch"):
            raise ReportError(f"unexpected point type {kind!r} in {path}")
        line = key[2]
        rule = next((rule for rule in exclusions if rule.matches(sources, path, line)), None)
        if rule:
            rule.used += 1
            excluded[path] += 1
            continue
        comment = key[4]
        if kind == "line":
            for number in point["lines"]:
                hits = line_points[path].setdefault(number, [])
                hits.append(point["count"] > 0)
        if kind == "branch" or comment in BRANCH_LINE_KINDS:
            branch_points[path][(line, key[3], comment)] = point["count"] > 0

    # Check every RTL module was built, from the source lists of the builds
    built = set()
    for listing in Path(args.build_root).glob("*/*__verFiles.dat"):
        for text in listing.read_text(errors="replace").splitlines():
            match = re.match(r'^S\s.*"([^"]+)"\s*$', text)
            if match:
                built.add(match.group(1))
    for path in rtl_module_files():
        if path in line_points or path in branch_points or excluded[path]:
            continue
        if path not in built:
            errors.append(f"{path} has no coverage points; no test builds it")

    # Tally files, unit folders and the total
    files = {}
    for path in sorted(set(line_points) | set(branch_points)):
        line_hit = sum(all(hits) for hits in line_points[path].values())
        line_total = len(line_points[path])
        branch_hit = sum(branch_points[path].values())
        branch_total = len(branch_points[path])
        files[path] = (line_hit, line_total, branch_hit, branch_total)
    if not files:
        raise ReportError("no RTL points found in the coverage data")

    units = defaultdict(lambda: [0, 0, 0, 0])
    for path, counts in files.items():
        unit = str(Path(path).parent)
        for index, value in enumerate(counts):
            units[unit][index] += value
    total = [sum(counts[index] for counts in files.values()) for index in range(4)]

    # Print the tables
    emit()
    emit("RTL coverage by file")
    emit(f"  {'file':40s} {'lines':17s}   {'branches':17s}")
    for path, (line_hit, line_total, branch_hit, branch_total) in files.items():
        emit(f"  {path:40s} {format_ratio(line_hit, line_total)}   {format_ratio(branch_hit, branch_total)}")
    emit()
    emit("RTL coverage by unit")
    for unit, (line_hit, line_total, branch_hit, branch_total) in sorted(units.items()):
        emit(f"  {unit + '/':40s} {format_ratio(line_hit, line_total)}   {format_ratio(branch_hit, branch_total)}")
    emit(f"  {'total':40s} {format_ratio(total[0], total[1])}   {format_ratio(total[2], total[3])}")

    # List the cover properties
    emit()
    emit("Cover properties")
    merged_user = defaultdict(int)
    for (_, path, line, name), count in user_points:
        merged_user[(path, line, name)] += count
    user_missed = [key for key, count in merged_user.items() if count == 0]
    for (path, line, name), count in sorted(merged_user.items()):
        emit(f"  {path}:{line:<5d} {name:32s} {count}")
    emit(f"  {len(merged_user) - len(user_missed)}/{len(merged_user)} cover properties hit")

    # List the covergroup bins
    emit()
    emit("Covergroup bins")
    if not bins:
        errors.append("no covergroup bins in the coverage data")
    groups = defaultdict(list)
    for (_, path, group, point_name, bin_name, _), count in bins:
        groups[(path, group, point_name)].append((bin_name, count))
    bins_hit = 0
    for (path, group, point_name), entries in sorted(groups.items()):
        hit = sum(1 for _, count in entries if count > 0)
        bins_hit += hit
        missed = [name for name, count in entries if count == 0]
        emit(f"  {group}.{point_name:24s} {hit:4d}/{len(entries):<4d} bins hit")
        if missed:
            emit(f"      missed: {' '.join(missed)}")
    emit(f"  {bins_hit}/{len(bins)} bins hit")

    # Record the exclusions
    emit()
    emit("Exclusions")
    for rule in exclusions:
        note = "" if rule.used else "  (matches nothing)"
        emit(f"  {rule.pattern} {rule.selector}: {rule.used} points{note}")

    # Rank the files, lowest first
    ranked = sorted(
        files.items(),
        key=lambda item: min(percent(item[1][0], item[1][1]), percent(item[1][2], item[1][3])),
    )
    missed_text = []
    missed_text.append("")
    missed_text.append("Missed lines and branches, lowest files first")
    for path, _ in ranked:
        missed_lines = sorted(number for number, hits in line_points[path].items() if not all(hits))
        missed_branches = sorted({line for (line, _, _), hit in branch_points[path].items() if not hit})
        if not missed_lines and not missed_branches:
            continue
        missed_text.append(f"  {path}")
        for number in sorted(set(missed_lines) | set(missed_branches)):
            what = "line" if number in missed_lines else "branch"
            if number in missed_lines and number in missed_branches:
                what = "both"
            missed_text.append(f"    {number:5d} {what:6s} {sources.text(path, number).strip()[:90]}")

    # Judge the result
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    below = line_percent < args.min or branch_percent < args.min
    emit()
    if below:
        emit(f"Lowest files (target {args.min:.0f}% of lines and branches)")
        for path, (line_hit, line_total, branch_hit, branch_total) in ranked[:LOWEST_SHOWN]:
            emit(f"  {path:40s} {format_ratio(line_hit, line_total)}   {format_ratio(branch_hit, branch_total)}")
        emit()
    if args.annotated:
        emit(f"Annotated sources are in {args.annotated}, and missed lines are listed in {args.out}")
    for error in errors:
        emit(f"coverage: ERROR {error}")
    verdict = "FAILED" if below or errors else "passed"
    emit(
        f"coverage: {verdict}, lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
        f"target {args.min:.0f}%, {len(errors)} errors"
    )

    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text("\n".join(report + missed_text) + "\n")
    return 1 if below or errors else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError) as error:
        print(f"coverage: ERROR {error}", flush=True)
        sys.exit(1)
