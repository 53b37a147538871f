#!/usr/bin/env python3
# =============================================================================
# report.py : coverage summary per unit and cover point check
# =============================================================================

import argparse
import fnmatch
import glob
import os
import re
import sys


def fail(message):
    print(f"coverage: FAILED, {message}")
    sys.exit(1)


def read_text(path):
    if not os.path.isfile(path):
        fail(f"missing file {path}")
    with open(path, encoding="latin-1") as handle:
        return handle.read().splitlines()


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def read_points(path):
    points = []
    for number, text in enumerate(read_text(path), 1):
        if text.startswith("#") or not text.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            fail(f"{path}:{number}: unparsed line")
        try:
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        except ValueError:
            fail(f"{path}:{number}: unparsed key")
        if not {"f", "t", "l"} <= fields.keys():
            fail(f"{path}:{number}: point without file, type or line")
        points.append((fields, int(match.group(2))))
    if not points:
        fail(f"{path} holds no coverage point")
    return points


def read_file_list(path):
    files = set()
    for text in read_text(path):
        text = re.sub(r"(#|//).*", "", text).strip()
        if text and text[0] not in "+-":
            files.add(os.path.normpath(text))
    return files


def read_exclusions(path):
    exclusions = []
    for number, text in enumerate(read_text(path), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        match = re.fullmatch(r"\s*(\S+)\s+(/.+?/|\d+(?:-\d+)?)(?:@(\w+))?\s+(.*\S)\s*", text)
        if not match:
            fail(f"{path}:{number}: want file, line range or /pattern/, and a reason")
        pattern, selector, kind, reason = match.groups()
        unit, _, pattern = pattern.rpartition(":")
        if selector.startswith("/"):
            test = re.compile(selector[1:-1])
        else:
            first, _, last = selector.partition("-")
            test = range(int(first), int(last or first) + 1)
        exclusions.append({"where": f"{path}:{number}", "unit": unit, "file": pattern,
                           "test": test, "kind": kind, "reason": reason, "points": 0})
    return exclusions


def line_numbers(span):
    numbers = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        numbers.extend(range(int(first), int(last or first) + 1))
    return numbers


# -----------------------------------------------------------------------------
# Line and branch coverage
# -----------------------------------------------------------------------------
def unit_of(fields, scope):
    hierarchy = fields.get("h", "")
    if hierarchy.startswith(scope + "."):
        return re.sub(r"^u_", "", hierarchy[len(scope) + 1:].split(".")[0])
    return hierarchy.split(".")[0] or os.path.basename(fields["f"])


# An exclusion whose file is written unit:file holds in that unit only
def excluded(fields, unit, exclusions, sources):
    for exclusion in exclusions:
        if not fnmatch.fnmatch(fields["f"], exclusion["file"]):
            continue
        if exclusion["unit"] and exclusion["unit"] != unit:
            continue
        if exclusion["kind"] and fields.get("o") != exclusion["kind"]:
            continue
        line = int(fields["l"])
        if isinstance(exclusion["test"], range):
            hit = line in exclusion["test"]
        else:
            text = sources.setdefault(fields["f"], read_text(fields["f"]))
            last = max(line_numbers(fields.get("S", fields["l"])) + [line])
            hit = bool(exclusion["test"].search("\n".join(text[line - 1:last])))
        if hit:
            exclusion["points"] += 1
            return True
    return False


def code_coverage(points, rtl, exclusions, scope):
    lines = {}
    branches = {}
    sources = {}
    for fields, count in points:
        path = os.path.normpath(fields["f"])
        if path not in rtl or fields["t"] not in ("line", "branch"):
            continue
        unit = unit_of(fields, scope)
        if excluded(fields, unit, exclusions, sources):
            continue
        for line in line_numbers(fields.get("S", fields["l"])):
            key = (unit, path, line)
            lines[key] = max(lines.get(key, 0), count)
        if fields["t"] == "branch":
            key = (unit, path, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            branches[key] = branches.get(key, 0) + count
    return lines, branches


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# -----------------------------------------------------------------------------
# Cover points
# -----------------------------------------------------------------------------
def declared_points(cover_file):
    text = "\n".join(read_text(cover_file))
    return set(re.findall(r"^\s*(\w+)\s*:\s*cover\s+property\b", text, re.MULTILINE))


def cover_points(points, cover_file):
    hits = {}
    for fields, count in points:
        if fields["t"] == "user" and os.path.normpath(fields["f"]) == cover_file:
            name = fields.get("o", "?")
            hits[name] = hits.get(name, 0) + count
    return hits


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", required=True)
    parser.add_argument("--merged", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-file", required=True)
    parser.add_argument("--scope", required=True)
    parser.add_argument("--minimum", type=float, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--failed-runs", type=int, default=0)
    options = parser.parse_args()

    points = read_points(options.merged)
    rtl = read_file_list(options.rtl)
    exclusions = read_exclusions(options.exclusions)
    cover_file = os.path.normpath(options.cover_file)
    lines, branches = code_coverage(points, rtl, exclusions, options.scope)
    if not lines or not branches:
        fail("no line or branch point of the listed RTL")

    # Per unit
    units = sorted({key[0] for key in lines} | {key[0] for key in branches})
    rows = []
    totals = [0, 0, 0, 0]
    for unit in units:
        counts = [sum(1 for key, hits in lines.items() if key[0] == unit and hits),
                  sum(1 for key in lines if key[0] == unit),
                  sum(1 for key, hits in branches.items() if key[0] == unit and hits),
                  sum(1 for key in branches if key[0] == unit)]
        totals = [total + count for total, count in zip(totals, counts)]
        rows.append((unit, *counts))
    rows.append(("total", *totals))

    report = [f"Coverage of the {options.block}", ""]
    report.append(f"{'Unit':<10} {'Lines':>11} {'Line %':>7} {'Branches':>11} {'Branch %':>8}")
    for unit, line_hit, line_total, branch_hit, branch_total in rows:
        report.append(f"{unit:<10} {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):>7.1f}"
                      f" {branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):>8.1f}")
    report.append("")
    places = [f"{exclusion['unit']}:{exclusion['file']}" if exclusion["unit"] else exclusion["file"]
              for exclusion in exclusions]
    width = max([24] + [len(place) for place in places])
    report.append(f"{'Excluded in':<{width}} {'Points':>6}  Reason")
    for place, exclusion in zip(places, exclusions):
        report.append(f"{place:<{width}} {exclusion['points']:>6}  {exclusion['reason']}")

    # Uncovered code, for new tests
    sources = {}
    uncovered = []
    for (unit, path, line), hits in sorted(lines.items()):
        if not hits:
            text = sources.setdefault(path, read_text(path))
            uncovered.append(f"{unit:<8} line   {path}:{line:<5} {text[line - 1].strip()}")
    for (unit, path, line, _, kind), hits in sorted(branches.items()):
        if not hits:
            text = sources.setdefault(path, read_text(path))
            uncovered.append(f"{unit:<8} {kind:<6} {path}:{line:<5} {text[line - 1].strip()}")

    # Cover points, with the runs that hit each
    cover = cover_points(points, cover_file)
    if not cover:
        fail(f"no cover point of {cover_file} in {options.merged}")
    runs = sorted(glob.glob(os.path.join(options.runs, "*.dat")))
    if not runs:
        fail(f"no run database in {options.runs}")
    hit_by = {name: [] for name in cover}
    for run in runs:
        for name, hits in cover_points(read_points(run), cover_file).items():
            if hits and name in hit_by:
                hit_by[name].append(os.path.basename(run)[:-4])
    report.append("")
    report.append(f"{'Cover point':<40} {'Hits':>9}  Runs")
    for name in sorted(cover):
        report.append(f"{name:<40} {cover[name]:>9}  {' '.join(hit_by[name]) or '-'}")
    missed = sorted(name for name, hits in cover.items() if not hits)
    absent = sorted(declared_points(cover_file) - set(cover))

    # Other checkers' cover properties are listed but do not gate
    others = sorted({f"{fields.get('h', '?')}" for fields, count in points
                     if fields["t"] == "user" and os.path.normpath(fields["f"]) != cover_file
                     and not count})

    os.makedirs(options.out, exist_ok=True)
    with open(os.path.join(options.out, "summary.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    with open(os.path.join(options.out, "uncovered.txt"), "w") as handle:
        handle.write("\n".join(uncovered + [""] + [f"checker cover never hit: {name}" for name in others]) + "\n")
    print("\n".join(report))

    # Verdict
    errors = []
    for exclusion in exclusions:
        if not exclusion["points"]:
            errors.append(f"{exclusion['where']} matches no point")
    if percent(totals[0], totals[1]) < options.minimum:
        errors.append(f"line coverage {percent(totals[0], totals[1]):.1f}% is below {options.minimum:g}%")
    if percent(totals[2], totals[3]) < options.minimum:
        errors.append(f"branch coverage {percent(totals[2], totals[3]):.1f}% is below {options.minimum:g}%")
    if options.failed_runs:
        errors.append(f"failing Verilator lines of the test list: {options.failed_runs}")
    if missed:
        errors.append(f"cover points never hit: {' '.join(missed)}")
    if absent:
        errors.append(f"cover points missing from the database: {' '.join(absent)}")
    figures = (f"{options.block}: lines {percent(totals[0], totals[1]):.1f}%, branches "
               f"{percent(totals[2], totals[3]):.1f}%, {len(cover) - len(missed)} of {len(cover) + len(absent)} "
               f"cover points")
    with open(os.path.join(options.out, "verdict.txt"), "w") as handle:
        handle.write(f"{figures}, {'FAILED' if errors else 'passed'}\n")
    if errors:
        fail(f"{options.block}: " + "; ".join(errors))
    print(f"coverage: {options.block} passed, {len(uncovered)} uncovered lines and branches in "
          f"{options.out}/uncovered.txt")


if __name__ == "__main__":
    main()
