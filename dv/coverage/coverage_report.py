#!/usr/bin/env python3
"""Line and branch coverage of rtl/ and the test plan cover points, from a merged coverage.dat."""

import argparse
import collections
import re
import sys

TARGET = 90.0
KEY_RE = re.compile(r"^C '(.*)' (\d+)$")


def parse_points(path):
    points = collections.defaultdict(int)
    with open(path, encoding="utf-8") as data:
        header = data.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise SystemExit(f"{path}: not a coverage file")
        for number, line in enumerate(data, 2):
            line = line.rstrip("\n")
            if not line:
                continue
            match = KEY_RE.match(line)
            if not match:
                raise SystemExit(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            # Instances and parameter sets of one module share a source point,
            # so every cover property needs a label of its own
            key = (fields.get("f", ""), int(fields.get("l", "0")), fields.get("n", ""),
                   fields.get("t", ""), fields.get("o", ""))
            points[key] += int(match.group(2))
    return points


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as lines:
        for number, line in enumerate(lines, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            parts = line.split("\t")
            if len(parts) != 3 or not all(part.strip() for part in parts):
                raise SystemExit(f"{path}:{number}: expected file, source text and reason separated by tabs")
            exclusions.append((number, parts[0].strip(), parts[1].strip(), parts[2].strip()))
    return exclusions


def resolve_exclusions(exclusions, path):
    """Map each exclusion to its source lines; a stale or ambiguous entry is an error.

    The text names one line, or "first ... last" names the lines from the one
    line holding first to the next line holding last.
    """
    excluded = {}
    errors = []
    for number, file_name, text, _reason in exclusions:
        first, _, last = text.partition(" ... ")
        try:
            with open(file_name, encoding="utf-8") as source:
                lines = source.read().split("\n")
        except OSError as error:
            errors.append(f"{path}:{number}: {error}")
            continue
        hits = [index for index, line in enumerate(lines, 1) if first in line]
        if len(hits) != 1:
            errors.append(f"{path}:{number}: '{first}' found on {len(hits)} lines of {file_name}")
            continue
        end = hits[0]
        if last:
            ends = [index for index in range(hits[0], len(lines) + 1) if last in lines[index - 1]]
            if not ends:
                errors.append(f"{path}:{number}: '{last}' not found after line {hits[0]} of {file_name}")
                continue
            end = ends[0]
        for line in range(hits[0], end + 1):
            excluded[(file_name, line)] = number
    return excluded, errors


def read_cover_points(path):
    rows = []
    with open(path, encoding="utf-8") as lines:
        for number, line in enumerate(lines, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            parts = line.split("\t")
            if len(parts) != 3:
                raise SystemExit(f"{path}:{number}: expected test, cover point and cover names")
            rows.append(tuple(part.strip() for part in parts))
    return rows


def read_known_missed(path):
    """Cover points that no test hits today: cover name, then the reason."""
    known = {}
    with open(path, encoding="utf-8") as lines:
        for number, line in enumerate(lines, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            if not reason.strip():
                raise SystemExit(f"{path}:{number}: expected a cover name and its reason")
            known[name] = number
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--known-missed")
    args = parser.parse_args()

    points = parse_points(args.merged)
    excluded, errors = resolve_exclusions(read_exclusions(args.exclusions), args.exclusions)

    # Line and branch points of rtl/ per file
    per_file = collections.defaultdict(lambda: [0, 0, 0])
    used = set()
    for (file_name, line, _column, kind, _comment), count in points.items():
        if not file_name.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        if (file_name, line) in excluded:
            used.add(excluded[(file_name, line)])
            per_file[file_name][2] += 1
            continue
        per_file[file_name][0] += 1
        per_file[file_name][1] += count > 0
    for number in sorted(set(excluded.values()) - used):
        errors.append(f"{args.exclusions}:{number}: no coverage point in the excluded lines")

    if not per_file:
        errors.append("no line or branch points from rtl/")
    total = sum(entry[0] for entry in per_file.values())
    hit = sum(entry[1] for entry in per_file.values())
    print(f"{'file':34} {'points':>7} {'hit':>7} {'excl':>5} {'percent':>8}")
    for file_name in sorted(per_file, key=lambda name: (per_file[name][1] / max(per_file[name][0], 1), name)):
        count, covered, skipped = per_file[file_name]
        percent = 100.0 * covered / count if count else 100.0
        print(f"{file_name:34} {count:7} {covered:7} {skipped:5} {percent:7.2f}%")
    percent = 100.0 * hit / total if total else 0.0
    skipped = sum(entry[2] for entry in per_file.values())
    print(f"{'total':34} {total:7} {hit:7} {skipped:5} {percent:7.2f}%  (target {TARGET:.0f}%)")
    below = percent < TARGET

    # Test plan cover points, from cover properties in the coverage build
    user_hits = collections.defaultdict(int)
    user_lines = collections.defaultdict(set)
    for (file_name, line, _column, kind, comment), count in points.items():
        if kind == "user":
            user_hits[comment] += count
            user_lines[comment].add((file_name, line))
    for label, places in sorted(user_lines.items()):
        if len(places) > 1:
            errors.append(f"cover label {label} is used by {len(places)} properties")
    known = read_known_missed(args.known_missed) if args.known_missed else {}
    rows = read_cover_points(args.cover_points)
    names = {name for _test, _text, field in rows for name in field.split(",")}
    for name, number in sorted(known.items()):
        if name not in names:
            errors.append(f"{args.known_missed}:{number}: {name} is not a cover point of the plan")

    # A row with several names, one per build, is hit when each of them is
    hit_rows = 0
    known_rows = []
    unlisted = []
    listed_hit = []
    print()
    print(f"{'test':18} {'cover point':58} {'property':30} {'count':>8}")
    for test, text, field in rows:
        if field.startswith("missing"):
            errors.append(f"cover point '{text}' has no cover property")
            continue
        for name in field.split(","):
            if name not in user_hits:
                status = "absent"
            else:
                status = str(user_hits[name]) if user_hits[name] else "not hit"
            if status in ("absent", "not hit"):
                if name in known:
                    status += ", known"
                    known_rows.append(name)
                else:
                    unlisted.append(name)
            elif name in known:
                listed_hit.append(name)
            print(f"{test:18} {text[:58]:58} {name[:30]:30} {status:>8}")
        if all(user_hits.get(name, 0) for name in field.split(",")):
            hit_rows += 1
    print(f"cover points hit: {hit_rows} of {len(rows)}")
    for name in known_rows:
        print(f"known miss: {name}, listed in {args.known_missed}")
    for name in listed_hit:
        print(f"listed as a known miss but hit: {name}, take it off {args.known_missed}")
    for name in unlisted:
        print(f"missed and not listed as known: {name}")
    missed = len(unlisted)

    for error in errors:
        print(f"error: {error}")
    if below:
        print(f"line and branch coverage {percent:.2f}% is below {TARGET:.0f}%")
    return 1 if errors or below or missed else 0


if __name__ == "__main__":
    sys.exit(main())
