#!/usr/bin/env python3
# =============================================================================
# nr_coverage_report.py
# Per-unit line, branch and cover point figures
# =============================================================================
import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

THRESHOLD = 90.0
RTL_PREFIX = "rtl/"


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------

def read_points(path):
    """Yields (fields, count) for every record of a coverage data file."""
    record = re.compile(r"^C '(.*)' (\d+)$")
    for number, text in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if not text or text.startswith("#"):
            continue
        match = record.match(text)
        if not match:
            raise SystemExit(f"{path}:{number}: unparsed coverage record")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        yield fields, int(match.group(2))


# -----------------------------------------------------------------------------
# Waivers
# -----------------------------------------------------------------------------

class Waiver:
    def __init__(self, origin, pattern, selector, reason):
        self.origin = origin
        self.pattern = pattern
        self.selector = selector
        self.reason = reason
        self.used = 0
        self.first = self.last = None
        self.regex = None
        if selector.startswith("/") and selector.endswith("/") and len(selector) > 2:
            self.regex = re.compile(selector[1:-1])
        elif selector != "ifndef-SYNTHESIS":
            bounds = re.fullmatch(r"(\d+)(?:-(\d+))?", selector)
            if not bounds:
                raise SystemExit(f"{origin}: bad line range or pattern '{selector}'")
            self.first = int(bounds.group(1))
            self.last = int(bounds.group(2) or bounds.group(1))

    def matches(self, file, line, sources):
        if not fnmatch.fnmatch(file, self.pattern):
            return False
        if self.regex:
            text = sources.line(file, line)
            return text is not None and bool(self.regex.search(text))
        if self.first is not None:
            return self.first <= line <= self.last
        return line in sources.synthesis_off(file)


def read_waivers(path):
    waivers = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        origin = f"{path}:{number}"
        if len(parts) < 3 or len(parts[2].split()) < 3:
            raise SystemExit(f"{origin}: every waiver needs a file, a range or pattern, "
                             "and a reason of at least three words")
        waivers.append(Waiver(origin, *parts))
    return waivers


class Sources:
    """Source text and the lines under `ifndef SYNTHESIS, read on demand."""

    def __init__(self):
        self.text = {}
        self.off = {}

    def lines(self, file):
        if file not in self.text:
            path = Path(file)
            self.text[file] = path.read_text(errors="replace").splitlines() if path.is_file() else None
        return self.text[file]

    def line(self, file, number):
        lines = self.lines(file)
        if lines is None or not 1 <= number <= len(lines):
            return None
        return lines[number - 1]

    def synthesis_off(self, file):
        if file in self.off:
            return self.off[file]
        # Stack of (is an `ifndef SYNTHESIS block, in its first branch)
        stack = []
        found = set()
        for number, text in enumerate(self.lines(file) or [], 1):
            directive = re.match(r"\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", text)
            if directive:
                word, name = directive.groups()
                if word in ("ifdef", "ifndef"):
                    stack.append([word == "ifndef" and name == "SYNTHESIS", True])
                elif word in ("elsif", "else") and stack:
                    stack[-1][1] = False
                elif word == "endif" and stack:
                    stack.pop()
                found.add(number)
                continue
            if any(synth and first for synth, first in stack):
                found.add(number)
        self.off[file] = found
        return found


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------

def unit_of(file):
    parts = file[len(RTL_PREFIX):].split("/")
    if len(parts) == 1:
        return Path(parts[0]).stem
    return parts[0]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="merged coverage data file")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--cover-file", required=True, help="source of the covergroups")
    parser.add_argument("--uncovered", help="file that receives the unhit RTL points")
    parser.add_argument("--design", required=True, help="file list of the shipped design")
    args = parser.parse_args()

    waivers = read_waivers(args.waivers)
    sources = Sources()

    # Merge points of every instance and build by source position
    code = defaultdict(int)
    bins = defaultdict(int)
    for fields, count in read_points(args.data):
        kind = fields.get("t", "")
        file = fields.get("f", "")
        if kind in ("line", "branch") and file.startswith(RTL_PREFIX):
            key = (file, int(fields.get("l", 0)), int(fields.get("n", 0)), kind, fields.get("o", ""))
            code[key] += count
        elif kind == "covergroup" and file == args.cover_file:
            group = fields.get("page", "").split("/", 1)[-1]
            bins[(group, fields.get("h", ""))] += count

    if not code:
        print("FAIL  no RTL line or branch points in the coverage data")
        return 1

    # Apply waivers
    totals = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "waived": 0})
    unhit = []
    for key, count in sorted(code.items()):
        file, line, _, kind, comment = key
        unit = totals[unit_of(file)]
        waiver = next((w for w in waivers if w.matches(file, line, sources)), None)
        if waiver:
            waiver.used += 1
            unit["waived"] += 1
            continue
        unit[kind][1] += 1
        if count:
            unit[kind][0] += 1
        else:
            unhit.append(f"{file}:{line} {kind} {comment}")

    # A module file of the design without a single point was never built or
    # run by a passing test, so it is reported rather than left out of the total.
    # Verilator places points only in procedural blocks and on conditional
    # operators, so a module of instances and plain assignments has none.
    measured = {key[0] for key in code}
    unmeasured = []
    structural = []
    for file in Path(args.design).read_text().split():
        if file.startswith(RTL_PREFIX) and file.endswith(".sv") and file not in measured:
            text = re.sub(r"//.*", "", Path(file).read_text(errors="replace"))
            text = re.sub(r"^\s*(localparam|parameter)\b.*$", "", text, flags=re.M)
            if not re.search(r"^\s*module\b", text, re.M):
                continue
            if re.search(r"\b(always\w*|initial|final)\b|\?", text):
                unmeasured.append(file)
                totals[unit_of(file)]
            else:
                structural.append(file)

    # Unit table
    print()
    print("Code coverage of rtl/ (Verilator line and branch points)")
    print(f"{'Unit':<10} {'Line hit':>10} {'Line %':>7} {'Branch hit':>12} {'Branch %':>9} {'Waived':>7}")
    grand = {"line": [0, 0], "branch": [0, 0], "waived": 0}
    for name in sorted(totals):
        unit = totals[name]
        for kind in ("line", "branch"):
            grand[kind][0] += unit[kind][0]
            grand[kind][1] += unit[kind][1]
        grand["waived"] += unit["waived"]
        line_hit, line_total = unit["line"]
        branch_hit, branch_total = unit["branch"]
        if line_total + branch_total + unit["waived"] == 0:
            print(f"{name:<10} {'no data':>10}")
            continue
        print(f"{name:<10} {f'{line_hit}/{line_total}':>10} {percent(line_hit, line_total):>6.1f}% "
              f"{f'{branch_hit}/{branch_total}':>12} {percent(branch_hit, branch_total):>8.1f}% "
              f"{unit['waived']:>7}")
    line_pct = percent(*grand["line"])
    branch_pct = percent(*grand["branch"])
    print(f"{'total':<10} {'{}/{}'.format(*grand['line']):>10} {line_pct:>6.1f}% "
          f"{'{}/{}'.format(*grand['branch']):>12} {branch_pct:>8.1f}% {grand['waived']:>7}")

    for file in structural:
        print(f"NOTE  {file} holds no procedural code or conditional, so it has no points")
    for file in unmeasured:
        print(f"NOTE  {file} has no data from any passing run")
    if unmeasured:
        print(f"The total leaves out the {len(unmeasured)} files above.")

    if args.uncovered:
        Path(args.uncovered).write_text("\n".join(unhit) + "\n")

    # Waivers that match nothing are listed so that they can be removed
    for waiver in waivers:
        if not waiver.used:
            print(f"NOTE  waiver {waiver.origin} matches no point")

    # Cover points
    print()
    print("Cover points of the top-level testbench")
    missed = []
    groups = defaultdict(list)
    for (group, name), count in sorted(bins.items()):
        groups[group].append((name, count))
        if count == 0:
            missed.append(f"{group} {name}")
    for group, entries in groups.items():
        hit = sum(1 for _, count in entries if count)
        print(f"{group:<22} {hit:>3}/{len(entries):<3} bins hit")
    for entry in missed:
        print(f"UNHIT {entry}")

    status = 0
    if not bins:
        print("FAIL  no cover point data from the top-level testbench")
        status = 1
    if unmeasured:
        print(f"FAIL  {len(unmeasured)} design files not measured")
        status = 1
    if missed:
        print(f"FAIL  {len(missed)} of {len(bins)} cover bins unhit")
        status = 1
    for kind, value in (("line", line_pct), ("branch", branch_pct)):
        if value < THRESHOLD:
            print(f"FAIL  total {kind} coverage {value:.1f}% is under {THRESHOLD:.0f}%")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
