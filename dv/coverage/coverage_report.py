#!/usr/bin/env python3
"""Coverage report of the RTL and the test plan's cover points."""

import argparse
import os
import re
import sys
from collections import defaultdict

POINT = re.compile(r"^C '(.*)' (\d+)\s*$")
PORT_COVER = re.compile(r"port cover: (\d+) of (\d+) burst shapes seen(?:, missing (.*))?$")
SHAPE_POINTS = {"c_ar_shape": "AR", "c_aw_shape": "AW"}
BURSTS = ("FIXED", "INCR", "WRAP")

errors = []


def error(message):
    errors.append(message)
    print(f"ERROR: {message}")


def parse_ranges(text):
    lines = set()
    for part in text.split(","):
        part = part.strip()
        if not part:
            continue
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        else:
            lines.add(int(part))
    return lines


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        first = handle.readline()
        if not first.startswith("# SystemC::Coverage"):
            raise ValueError(f"{path} is not a coverage file")
        for number, text in enumerate(handle, 2):
            if not text.strip():
                continue
            match = POINT.match(text)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, _, value = item.partition("\x02")
                fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def relative(path, root):
    if os.path.isabs(path):
        return os.path.relpath(path, root)
    return os.path.normpath(path)


def read_exclusions(path, sources):
    """Each line: file | lines | text of the first line | reason."""
    excluded = defaultdict(dict)
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|")]
            if len(fields) != 4 or not all(fields):
                error(f"{path}:{number}: expected file | lines | anchor | reason")
                continue
            name, span, anchor, reason = fields
            if name not in sources:
                try:
                    with open(name, encoding="utf-8", errors="replace") as source:
                        sources[name] = source.read().splitlines()
                except OSError:
                    error(f"{path}:{number}: no file {name}")
                    continue
            try:
                low, _, high = span.partition("-")
                low = int(low)
                high = int(high) if high else low
            except ValueError:
                error(f"{path}:{number}: unparsed line range {span}")
                continue
            body = sources[name]
            if not (1 <= low <= len(body) and anchor in body[low - 1]):
                hits = [index + 1 for index, line in enumerate(body) if anchor in line]
                if len(hits) != 1:
                    error(f"{path}:{number}: stale exclusion, '{anchor}' is not on line {low} of {name}")
                    continue
                high += hits[0] - low
                low = hits[0]
            for line in range(low, high + 1):
                excluded[name][line] = reason
    return excluded


def read_plan_points(path):
    """Names of the Features section, and the builds that each checker cover point must be hit in."""
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    match = re.search(r"^Features\n-+\n(.*?)(?=^\S[^\n]*\n-{3,}\n)", text, re.S | re.M)
    if not match:
        return None, {}
    names = []
    for name in re.findall(r"``(c_\w+)``", match.group(1)):
        if name not in names:
            names.append(name)
    builds = {}
    scopes = {"both": ("large", "small"), "large": ("large",), "none": ()}
    for name, scope in re.findall(r"^``(c_\w+)``\s.*\s(both|large|none)\s*$", match.group(1), re.M):
        builds[name] = scopes[scope]
    return names, builds


def read_user_points(path):
    counts = defaultdict(int)
    for point in read_points(path):
        if point.get("t", "") == "user":
            counts[point.get("o", "")] += point["count"]
    return counts


def all_shapes(channel):
    shapes = []
    for burst in BURSTS:
        for size in range(6):
            for aligned in ("aligned", "unaligned"):
                if size == 0 and aligned == "unaligned":
                    continue
                shapes.append(f"{channel}/{burst}/{1 << size}/{aligned}")
    return shapes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--keep-failed", type=int, default=0)
    parser.add_argument("--areas", type=int, default=10)
    args = parser.parse_args()
    root = os.getcwd()
    out = os.path.dirname(args.data) or "."

    # Read the merged data
    try:
        points = read_points(args.data)
    except (OSError, ValueError) as problem:
        error(f"coverage data: {problem}")
        return 1

    # Read the test outcomes
    top_logs = []
    counted_failures = []
    try:
        with open(args.results, encoding="utf-8") as handle:
            for text in handle:
                fields = text.split()
                if len(fields) != 6:
                    error(f"{args.results}: unparsed line {text.strip()}")
                    continue
                tag, status, kind, _, log, data = fields
                counted = status == "pass" or (args.keep_failed and os.path.getsize(data) > 0
                                               if os.path.exists(data) else False)
                if status != "pass" and counted:
                    counted_failures.append(tag)
                if counted and kind == "top":
                    top_logs.append((log, status == "pass"))
    except OSError as problem:
        error(f"test results: {problem}")
    if counted_failures:
        print(f"PROVISIONAL: the figures count {len(counted_failures)} failed run(s) as well")

    # Sum every point over its instances
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    user = defaultdict(int)
    for point in points:
        name = relative(point.get("f", ""), root)
        kind = point.get("t", "")
        count = point["count"]
        if kind == "user":
            user[point.get("o", "")] += count
            continue
        if not name.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        span = point.get("S", "")
        if span:
            covered = parse_ranges(span)
        elif kind == "line":
            covered = {int(point["l"])}
        else:
            covered = set()
        for line in covered:
            lines[name][line] = max(lines[name][line], count)
        if kind == "branch":
            key = (int(point["l"]), int(point.get("n", 0)), point.get("o", ""))
            branches[name][key] += count

    if not lines:
        error("no RTL line in the coverage data")
        return 1

    # Apply the exclusions
    sources = {}
    for name in lines:
        with open(name, encoding="utf-8", errors="replace") as handle:
            sources[name] = handle.read().splitlines()
    excluded = read_exclusions(args.exclusions, sources)
    excluded_count = 0
    for name, reasons in excluded.items():
        if name not in lines:
            continue
        for line in reasons:
            if line in lines[name]:
                del lines[name][line]
                excluded_count += 1
        for key in [key for key in branches[name] if key[0] in reasons]:
            del branches[name][key]
            excluded_count += 1

    # Report lines and branches per file
    print(f"{'RTL file':<28} {'lines':>15} {'branches':>15}")
    total = [0, 0, 0, 0]
    for name in sorted(lines):
        line_hit = sum(1 for count in lines[name].values() if count)
        line_all = len(lines[name])
        branch_hit = sum(1 for count in branches[name].values() if count)
        branch_all = len(branches[name])
        total = [total[0] + line_hit, total[1] + line_all, total[2] + branch_hit, total[3] + branch_all]
        print(f"{os.path.basename(name):<28} {percent(line_hit, line_all):>15} {percent(branch_hit, branch_all):>15}")
    print(f"{'total':<28} {percent(total[0], total[1]):>15} {percent(total[2], total[3]):>15}")
    print(f"{excluded_count} lines and branches excluded, reasons in {args.exclusions}")

    # Find the largest uncovered areas
    areas = []
    listing = []
    for name in sorted(lines):
        missed_branches = defaultdict(int)
        for (line, _, _), count in branches[name].items():
            if not count:
                missed_branches[line] += 1
        coverable = sorted(set(lines[name]) | set(missed_branches))
        area = None
        for line in coverable:
            missed = lines[name].get(line, 1) == 0 or missed_branches.get(line, 0) > 0
            if missed:
                listing.append(f"{name}:{line}: {sources[name][line - 1].strip()}")
                weight = (1 if lines[name].get(line, 1) == 0 else 0) + missed_branches.get(line, 0)
                if area is None:
                    area = [name, line, line, 0]
                area[2] = line
                area[3] += weight
            elif area is not None:
                areas.append(area)
                area = None
        if area is not None:
            areas.append(area)
    areas.sort(key=lambda area: -area[3])
    print(f"largest uncovered areas (missed lines plus missed branches), all in {out}/uncovered.txt")
    for name, low, high, weight in areas[: args.areas]:
        text = sources[name][low - 1].strip()
        print(f"  {name}:{low}-{high} ({weight}) {text[:60]}")
    with open(os.path.join(out, "uncovered.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(listing) + "\n")

    # Collect the burst shapes seen by the port checker; a failed run ends before it prints them
    seen = {channel: set() for channel in SHAPE_POINTS.values()}
    for log, passed in top_logs:
        found = False
        with open(log, encoding="utf-8", errors="replace") as handle:
            for text in handle:
                match = PORT_COVER.search(text.strip())
                if not match:
                    continue
                found = True
                missing = set((match.group(3) or "").split())
                for channel in seen:
                    seen[channel].update(set(all_shapes(channel)) - missing)
        if passed and not found:
            error(f"{log}: no port cover line")

    # Report the cover points of the test plan
    names, plan_builds = read_plan_points(args.plan)
    if not names:
        error(f"{args.plan}: no cover point in the Features section")
        names = []

    # Read each build's top-level runs for the points that must be hit in every build
    build_user = {}
    for build in ("large", "small"):
        path = os.path.join(out, f"top_{build}.dat")
        if os.path.exists(path):
            try:
                build_user[build] = read_user_points(path)
            except (OSError, ValueError) as problem:
                error(f"coverage data of the {build} build: {problem}")
    hit = []
    missed = []
    reported = []
    for name in names:
        if name in SHAPE_POINTS:
            channel = SHAPE_POINTS[name]
            shapes = all_shapes(channel)
            absent = [shape for shape in shapes if shape not in seen[channel]]
            label = f"{name} ({len(shapes) - len(absent)} of {len(shapes)})"
            if absent:
                missed.append(f"{label}, missing {' '.join(absent)}")
            else:
                hit.append(label)
        elif not top_logs:
            missed.append(f"{name} (no passing top-level test)")
        elif name not in user:
            error(f"cover point {name} of the test plan is not in the coverage data")
        elif name in plan_builds and not plan_builds[name]:
            reported.append(f"{name} ({user[name]}, not required, see the test plan)")
        elif name in plan_builds:
            per_build = []
            absent = []
            for build in plan_builds[name]:
                if build not in build_user:
                    absent.append(f"no passing top-level test in the {build} build")
                elif name not in build_user[build]:
                    error(f"cover point {name} is not in the coverage data of the {build} build")
                    absent.append(f"not in the {build} build")
                elif build_user[build][name]:
                    per_build.append(f"{build} {build_user[build][name]}")
                else:
                    absent.append(f"not hit in the {build} build")
            if absent:
                missed.append(f"{name} ({', '.join(absent)})")
            else:
                hit.append(f"{name} ({', '.join(per_build)})")
        elif user[name]:
            hit.append(f"{name} ({user[name]})")
        else:
            missed.append(name)
    print(f"cover points of the test plan: {len(hit)} hit, {len(missed)} missed, {len(reported)} reported only")
    for label in hit:
        print(f"  hit    {label}")
    for label in missed:
        print(f"  missed {label}")
    for label in reported:
        print(f"  report {label}")
    if missed:
        error(f"{len(missed)} cover points of the test plan missed")

    # Compare the totals with the target
    line_figure = 100.0 * total[0] / total[1] if total[1] else 0.0
    branch_figure = 100.0 * total[2] / total[3] if total[3] else 0.0
    verdict = "met" if line_figure >= args.target and branch_figure >= args.target else "MISSED"
    print(f"make coverage: lines {line_figure:.1f} %, branches {branch_figure:.1f} %, "
          f"target {args.target:g} %: {verdict}")
    if line_figure < args.target:
        error(f"line coverage {total[0]} of {total[1]} ({line_figure:.2f} %) is below the {args.target:g} % target")
    if branch_figure < args.target:
        error(f"branch coverage {total[2]} of {total[3]} ({branch_figure:.2f} %) is below the {args.target:g} % target")
    return 1 if errors else 0


def percent(hit, total):
    if not total:
        return "-"
    return f"{hit}/{total} {100.0 * hit / total:5.1f}%"


if __name__ == "__main__":
    sys.exit(main())
