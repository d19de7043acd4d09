#!/usr/bin/env python3
"""Line and branch figures of the RTL from a merged Verilator coverage file."""

import argparse
import collections
import math
import os
import sys

UNITS = ("rtl/common", "rtl/l1", "rtl/bus", "rtl/l2", "rtl/mem", "rtl/tsd_top.sv")
SKIPPED_DIRS = ("rtl/macros/", "rtl/checkers/")
KINDS = ("line", "branch", "both")


def read_points(path):
    """Return the records of a coverage file as dictionaries with an integer count."""
    points = []
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            key, count = text[3:].rstrip("\n").rsplit("' ", 1)
            fields = dict(part.split("\x02", 1) for part in key.split("\x01")[1:])
            fields["count"] = int(count)
            points.append(fields)
    return points


def span_of(point):
    """Source lines a point stands for: its S ranges, or its own line."""
    lines = []
    for part in point.get("S", point["l"]).split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def is_rtl(path):
    return path.startswith("rtl/") and not path.startswith(SKIPPED_DIRS)


def unit_of(path):
    for unit in UNITS:
        if path == unit or path.startswith(unit + "/"):
            return unit
    return os.path.dirname(path)


def read_exclusions(path, root):
    """Parse the exclusion file; return the entries and a list of problems."""
    entries = []
    problems = []
    sources = {}
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split(" | ")]
            where = f"{path}:{number}"
            if len(fields) != 5 or not all(fields):
                problems.append(f"{where}: expected file | lines | kind | text | reason")
                continue
            file_name, lines, kind, expected, reason = fields
            first, _, last = lines.partition("-")
            if not first.isdigit() or not (last or first).isdigit() or kind not in KINDS:
                problems.append(f"{where}: bad line range or kind")
                continue
            first, last = int(first), int(last or first)

            # Check that the code is still where the entry says
            if file_name not in sources:
                try:
                    with open(os.path.join(root, file_name), encoding="utf-8") as source:
                        sources[file_name] = source.read().split("\n")
                except OSError:
                    sources[file_name] = None
            source = sources[file_name]
            if source is None or first > len(source) or expected not in source[first - 1]:
                problems.append(f"{where}: '{expected}' is no longer on {file_name}:{first}")
                continue
            entries.append((file_name, first, last, kind, reason))
    return entries, problems


def cover_name(point):
    """Name of a cover property (module.label) or covergroup bin (module.group.point.bin)."""
    # Drop the suffix that Verilator gives each parameter set of a module (tsd_l1__Az2)
    module = point.get("page", "").split("/")[-1].split("__")[0]
    if point["t"] == "covergroup":
        # A covergroup of a class is named by Verilator with a prefix (__vlAnonCG_cg_request)
        group = point["h"].removeprefix("__vlAnonCG_")
        return f"{point['f'].split('/')[-1].rsplit('.', 1)[0]}.{group}"
    return f"{module}.{point['o']}"


def read_known_uncovered(path):
    """Cover points known not to be hit: name, then the reason."""
    known = {}
    problems = []
    try:
        with open(path, encoding="utf-8") as handle:
            for number, text in enumerate(handle, 1):
                text = text.strip()
                if not text or text.startswith("#"):
                    continue
                name, _, reason = text.partition(" ")
                if not reason.strip():
                    problems.append(f"{path}:{number}: {name} has no reason")
                known[name] = reason.strip()
    except OSError:
        problems.append(f"{path} cannot be read")
    return known, problems


def shortfall_listed(path):
    """True when the known issues' "Targets not met" section names make coverage."""
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().split("\n")
    except OSError:
        return False
    section = []
    inside = False
    for number, text in enumerate(lines):
        underline = lines[number + 1] if number + 1 < len(lines) else ""
        if text.strip() and underline.startswith("---") and len(underline) >= len(text.rstrip()):
            inside = text.strip() == "Targets not met"
            continue
        if inside:
            section.append(text)
    return "make coverage" in "\n".join(section)


def excluded(entries, file_name, line, kind):
    for entry_file, first, last, entry_kind, _ in entries:
        if entry_file == file_name and first <= line <= last and entry_kind in (kind, "both"):
            return True
    return False


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def row(name, lines, branches, width):
    return (f"{name:<{width}}  {lines[0]:>6}/{lines[1]:<6} {percent(*lines)}"
            f"  {branches[0]:>6}/{branches[1]:<6} {percent(*branches)}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("coverage", help="merged coverage file")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--root", default=".")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--uncovered", help="file to list unhit lines and branches in")
    parser.add_argument("--known-uncovered", action="append",
                        help="list of cover points known not to be hit, may be given again")
    parser.add_argument("--known-issues", default="doc/known_issues.rst")
    parser.add_argument("--report-only", action="store_true")
    args = parser.parse_args()

    entries, problems = read_exclusions(args.exclusions, args.root)

    # Sum every point over its instances
    counts = collections.Counter()
    cover_counts = collections.Counter()
    spans = {}
    for point in read_points(args.coverage):
        if point["t"] in ("user", "covergroup"):
            cover_counts[cover_name(point)] += point["count"]
        elif point["t"] in ("line", "branch") and is_rtl(point["f"]):
            key = (point["f"], int(point["l"]), point["n"], point["t"], point["o"])
            counts[key] += point["count"]
            spans[key] = span_of(point)

    # Take a line as hit when any point standing for it was hit
    line_hits = collections.defaultdict(dict)
    branch_hits = collections.defaultdict(dict)
    used = set()
    for key, count in counts.items():
        file_name, line, column, kind, comment = key
        for source_line in spans[key]:
            if excluded(entries, file_name, source_line, "line"):
                used.add((file_name, source_line, "line"))
                continue
            hits = line_hits[file_name]
            hits[source_line] = max(hits.get(source_line, 0), count)
        if comment == "block":
            continue
        if excluded(entries, file_name, line, "branch"):
            used.add((file_name, line, "branch"))
            continue
        branch_hits[file_name][(line, column, comment)] = count

    # Tabulate files, units and the total
    files = sorted(set(line_hits) | set(branch_hits))
    width = max([len(name) for name in files] + [24])
    table = {}
    for file_name in files:
        lines = line_hits.get(file_name, {})
        branches = branch_hits.get(file_name, {})
        table[file_name] = (
            (sum(1 for c in lines.values() if c), len(lines)),
            (sum(1 for c in branches.values() if c), len(branches)),
        )

    def total(names):
        picked = [table[name] for name in names]
        return ((sum(t[0][0] for t in picked), sum(t[0][1] for t in picked)),
                (sum(t[1][0] for t in picked), sum(t[1][1] for t in picked)))

    header = f"{'':<{width}}  {'lines':^20}  {'branches':^20}"
    print("coverage: files")
    print(header)
    for file_name in files:
        print(row(file_name, *table[file_name], width))
    print()
    print("coverage: units")
    print(header)
    for unit in sorted(set(UNITS) | {unit_of(name) for name in files}):
        names = [name for name in files if unit_of(name) == unit]
        if names:
            print(row(unit, *total(names), width))
        else:
            print(f"{unit:<{width}}  no coverage points (instances and assignments only)")
    merged_lines, merged_branches = total(files)
    print(row("merged", merged_lines, merged_branches, width))
    print()

    # List the exclusions and whether each still matches a point
    print(f"coverage: exclusions ({len(entries)})")
    for file_name, first, last, kind, reason in entries:
        matched = any(file_name == f and first <= l <= last for f, l, _ in used)
        lines = f"{first}" if first == last else f"{first}-{last}"
        note = "" if matched else "  (no point)"
        print(f"  {file_name}:{lines} {kind}: {reason}{note}")
    for problem in problems:
        print(f"  error: {problem}")
    print()

    # Report every cover point with its count and, when unhit, whether it is listed
    known = {}
    known_problems = []
    for path in args.known_uncovered or ["dv/coverage/known_uncovered.list"]:
        entries, entry_problems = read_known_uncovered(path)
        known.update(entries)
        known_problems.extend(entry_problems)
    lists = " and ".join(args.known_uncovered or ["dv/coverage/known_uncovered.list"])
    print(f"coverage: cover points ({len(cover_counts)}, {len(known)} listed as not yet hit)")
    for name in sorted(cover_counts):
        count = cover_counts[name]
        note = ""
        if name in known:
            note = "  listed: " + known[name] if not count else "  listed but hit"
        elif not count:
            note = "  NOT HIT"
        print(f"  {count:>8}  {name}{note}")
    if not cover_counts:
        print("  none found in the tests run")
    for name in sorted(set(known) - set(cover_counts)):
        known_problems.append(f"{lists} name {name}, which no test bench has")
    for problem in known_problems:
        print(f"  error: {problem}")
    print()

    # Write the unhit lines and branches for the owners
    if args.uncovered:
        with open(args.uncovered, "w", encoding="utf-8") as handle:
            for file_name in files:
                for line, count in sorted(line_hits.get(file_name, {}).items()):
                    if not count:
                        handle.write(f"{file_name}:{line}: line\n")
                for (line, _, comment), count in sorted(branch_hits.get(file_name, {}).items()):
                    if not count:
                        handle.write(f"{file_name}:{line}: branch {comment}\n")
        print(f"coverage: unhit lines and branches listed in {args.uncovered}")

    # Judge against the minimum. A shortfall named in the known issues is reported, not failed.
    failures = list(problems) + known_problems
    shortfalls = []
    for name, (hit, count) in (("line", merged_lines), ("branch", merged_branches)):
        if not count:
            failures.append(f"no {name} coverage points were recorded")
        elif 100.0 * hit / count < args.minimum:
            shortfalls.append(f"{name} coverage {percent(hit, count).strip()} is below "
                              f"{args.minimum:g}%")
    if shortfalls and not shortfall_listed(args.known_issues):
        failures.extend(shortfalls)
    else:
        for shortfall in shortfalls:
            print(f"coverage: SHORT {shortfall}, listed in {args.known_issues}")
    if not cover_counts:
        failures.append("no cover points were recorded")
    missed = [name for name, count in cover_counts.items() if not count and name not in known]
    if missed:
        failures.append(f"{len(missed)} cover points were never hit and are not listed")
    stale = [name for name, count in cover_counts.items() if count and name in known]
    if stale:
        failures.append(f"{len(stale)} listed cover points were hit; take them off {lists}")
    # Sum up what a run after a change of the RTL needs to mend
    hit_points = sum(1 for count in cover_counts.values() if count)
    print("coverage: summary")
    for name, (hit, count) in (("lines", merged_lines), ("branches", merged_branches)):
        if count:
            margin = hit - math.ceil(args.minimum * count / 100.0)
            verdict = f"{margin} above" if margin >= 0 else f"{-margin} short of"
            print(f"  {name}: {hit} of {count} ({percent(hit, count).strip()}), "
                  f"{verdict} the {args.minimum:g}% minimum")
    print(f"  cover points: {hit_points} of {len(cover_counts)} hit, "
          f"{len(cover_counts) - hit_points} unhit, "
          f"{sum(1 for name in known if cover_counts.get(name) == 0)} of them listed")
    print(f"  unhit and not listed ({len(missed)}), add a test or list with a reason:")
    for name in sorted(missed):
        print(f"    {name}")
    print(f"  listed but hit ({len(stale)}), take off the list:")
    for name in sorted(stale):
        print(f"    {name} hit {cover_counts[name]} times")
    print()

    for failure in failures:
        print(f"coverage: FAIL {failure}")
    if not failures:
        print("coverage: PASS")
    return 0 if args.report_only or not failures else 1


if __name__ == "__main__":
    sys.exit(main())
