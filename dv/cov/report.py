#!/usr/bin/env python3
import argparse
import collections
import re
import sys


def read_points(path):
    # One point per source location, summed over instances and over the builds merged.
    points = collections.Counter()
    with open(path, encoding="utf-8") as data:
        for line in data:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rsplit("' ", 1)
            fields = dict(part.split("\x02", 1) for part in key.split("\x01") if part)
            kind = fields.get("page", "").split("/")[0]
            where = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""))
            points[where] += int(count)
    return points


def check_exclusions(path):
    """Failures of the exclusion file: an entry that names lines must carry the text of its
    first and last line, and the source must still hold each text at its line."""
    failures = []
    texts = {}
    with open(path, encoding="utf-8") as config:
        for number, raw in enumerate(config, 1):
            text = raw.strip()
            named = re.match(r"// line (\d+): (.*)$", text)
            if named:
                texts[int(named.group(1))] = named.group(2).strip()
                continue
            entry = re.match(r'coverage_off\s+-file\s+"([^"]+)"(?:\s+-lines\s+(\d+)(?:-(\d+))?)?\s*$', text)
            if text.startswith("coverage_off") and not entry:
                failures.append(f"{path}:{number}: entry not understood: {text}")
            if not entry:
                if text and not text.startswith("//") and text != "`verilator_config":
                    failures.append(f"{path}:{number}: line not understood: {text}")
                continue
            pattern, first, last = entry.groups()
            if first is None:
                if texts:
                    failures.append(f"{path}:{number}: line texts above an entry without lines")
                texts = {}
                continue
            first = int(first)
            last = int(last) if last else first
            source_path = pattern.lstrip("*")
            try:
                with open(source_path, encoding="utf-8") as source:
                    source_lines = source.read().split("\n")
            except OSError:
                failures.append(f"{path}:{number}: {source_path} does not exist")
                texts = {}
                continue
            for needed in {first, last}:
                if needed not in texts:
                    failures.append(f"{path}:{number}: no text for line {needed} of {source_path}")
            for line, expected in sorted(texts.items()):
                if not first <= line <= last:
                    failures.append(f"{path}:{number}: text for line {line} outside {first}-{last}")
                elif line > len(source_lines) or source_lines[line - 1].strip() != expected:
                    found = source_lines[line - 1].strip() if line <= len(source_lines) else "(no line)"
                    failures.append(f"exclusion of {source_path}:{line} expects {expected!r}, "
                                    f"the line holds {found!r}")
            texts = {}
    if texts:
        failures.append(f"{path}: line texts after the last entry")
    return failures


def unit_of(path):
    match = re.match(r"(?:.*/)?rtl/(?:([a-z]+)/)?[^/]+$", path)
    if not match:
        return None
    return match.group(1) or "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--points", default="dv/cov/mtr_cov_points.sv")
    parser.add_argument("--missed", help="file for the uncovered RTL points")
    parser.add_argument("--exclusions", default="dv/cov/exclusions.vlt")
    args = parser.parse_args()

    points = read_points(args.data)
    table = collections.defaultdict(lambda: {"v_line": [0, 0], "v_branch": [0, 0]})
    missed = []
    for (path, line, column, kind, comment), count in points.items():
        unit = unit_of(path)
        if unit is None or kind not in ("v_line", "v_branch"):
            continue
        for name in (unit, "total"):
            table[name][kind][1] += 1
            table[name][kind][0] += count > 0
        if count == 0:
            missed.append((path, line, column, kind, comment))

    print(f"{'unit':8} {'lines':>16} {'%':>6} {'branches':>16} {'%':>6}")
    units = sorted(name for name in table if name != "total") + ["total"]
    for name in units:
        lines, branches = table[name]["v_line"], table[name]["v_branch"]
        print(f"{name:8} {lines[0]:>7} of {lines[1]:<6} {percent(*lines):6.1f} "
              f"{branches[0]:>7} of {branches[1]:<6} {percent(*branches):6.1f}")

    if args.missed:
        with open(args.missed, "w", encoding="utf-8") as out:
            for path, line, column, kind, comment in sorted(missed):
                out.write(f"{path}:{line}:{column} {kind} {comment}\n")

    # cover points of the test plan, named by their labels
    with open(args.points, encoding="utf-8") as source:
        labels = {number: match.group(1) for number, text in enumerate(source, 1)
                  for match in [re.match(r"\s*(\w+)\s*:\s*cover property", text)] if match}
    hits = collections.Counter()
    for (path, line, column, kind, comment), count in points.items():
        if kind == "v_user" and path.endswith(args.points) and line in labels:
            hits[labels[line]] += count
    failures = check_exclusions(args.exclusions)
    print()
    for line, label in sorted(labels.items()):
        print(f"cover {label:22} {hits[label]}")
        if hits[label] == 0:
            failures.append(f"cover point {label} missed")

    total = table["total"]
    for kind, name in (("v_line", "line"), ("v_branch", "branch")):
        value = percent(*total[kind])
        if value < args.min:
            failures.append(f"{name} coverage {value:.1f}% below {args.min:g}%")
    for failure in failures:
        print(f"FAIL coverage: {failure}")
    if not failures:
        print("PASS coverage")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
