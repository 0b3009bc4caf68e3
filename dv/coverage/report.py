#!/usr/bin/env python3
"""Line and branch figures of the RTL from merged Verilator coverage data."""

import argparse
import collections
import re
import shlex
import sys

BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
POINT_KINDS = BRANCH_KINDS | {"block"}
RULE_KINDS = POINT_KINDS | {"file", "line", "branch"}


def read_points(path):
    points = []
    with open(path) as data:
        for text in data:
            if not text.startswith("C '"):
                continue
            key, count = text[3:].rsplit("' ", 1)
            fields = dict(
                part.split("\x02", 1) for part in key.split("\x01") if "\x02" in part
            )
            fields["count"] = int(count)
            points.append(fields)
    return points


def span_lines(point):
    spans = point.get("S", "")
    if not spans:
        return []
    lines = []
    for span in spans.split(","):
        first, _, last = span.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_rules(path, sources, problems):
    rules = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{path}:{number}"
            try:
                words = shlex.split(text)
            except ValueError as error:
                problems.append(f"{where}: unparsed ({error})")
                continue
            if len(words) < 4:
                problems.append(f"{where}: needs file, kind, source text and reason")
                continue
            name, kind, match, reason = words[0], words[1], words[2], " ".join(words[3:])
            if kind not in RULE_KINDS:
                problems.append(f"{where}: unknown kind {kind}")
                continue
            if name not in sources:
                problems.append(f"{where}: no such RTL file {name}")
                continue
            rule = {"file": name, "kind": kind, "reason": reason, "where": where, "used": 0}
            if kind == "file":
                rule["line"] = None
            else:
                hits = [i for i, line in enumerate(sources[name], 1) if match in line]
                if len(hits) != 1:
                    problems.append(
                        f"{where}: source text {match!r} matches {len(hits)} lines of {name}"
                    )
                    continue
                rule["line"] = hits[0]
            rules.append(rule)
    return rules


def excluded(rules, name, line, kind, metric):
    for rule in rules:
        if rule["file"] != name:
            continue
        if rule["kind"] == "file":
            return rule
        if rule["line"] != line:
            continue
        if rule["kind"] == "line":
            return rule
        if metric == "branch" and (rule["kind"] == "branch" or rule["kind"] == kind):
            return rule
    return None


def percent(hit, total):
    return f"{100.0 * hit / total:6.1f}" if total else "     -"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--rtl", nargs="+", required=True)
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--uncovered", required=True)
    parser.add_argument("--cover-points", required=True)
    args = parser.parse_args()

    sources = {}
    for name in args.rtl:
        with open(name) as source:
            sources[name] = source.read().splitlines()

    problems = []
    rules = read_rules(args.exclusions, sources, problems)
    points = read_points(args.data)

    # merge points of one source position over hierarchies and builds
    merged = collections.defaultdict(int)
    users = collections.defaultdict(int)
    for point in points:
        page = point.get("page", "")
        name = point.get("f", "")
        if page.startswith("v_user") or page.startswith("v_covergroup"):
            if name.endswith("ipr_cov_points.sv"):
                label = point.get("h", "")
                if page.startswith("v_user"):
                    label = label.rsplit(".", 1)[-1]
                users[label] += point["count"]
            continue
        if name not in sources:
            continue
        kind = point.get("o", "")
        if kind not in POINT_KINDS:
            problems.append(f"{name}:{point.get('l')}: unknown point kind {kind!r}")
            continue
        key = (name, int(point["l"]), int(point.get("n", 0)), kind, point.get("S", ""))
        merged[key] += point["count"]

    line_hits = collections.defaultdict(dict)
    branch_hits = collections.defaultdict(dict)
    skipped_lines = collections.defaultdict(set)
    skipped_branches = collections.defaultdict(int)
    for (name, line, column, kind, spans), count in merged.items():
        point = {"S": spans}
        for number in span_lines(point) or ([] if kind == "else" else [line]):
            rule = excluded(rules, name, number, kind, "line")
            if rule:
                rule["used"] += 1
                skipped_lines[name].add(number)
                continue
            line_hits[name][number] = line_hits[name].get(number, 0) + count
        if kind in BRANCH_KINDS:
            rule = excluded(rules, name, line, kind, "branch")
            if rule:
                rule["used"] += 1
                skipped_branches[name] += 1
                continue
            branch_hits[name][(line, column, kind)] = count

    for rule in rules:
        if rule["used"] == 0 and rule["kind"] != "file":
            problems.append(f"{rule['where']}: exclusion matches no coverage point")

    print(f"{'module':28s} {'lines':>13s} {'line %':>7s} {'branches':>13s} {'branch %':>8s}  excluded")
    total_lines = [0, 0]
    total_branches = [0, 0]
    uncovered = []
    for name in sorted(sources):
        module = name.rsplit("/", 1)[-1][:-2]
        lines = line_hits.get(name, {})
        branches = branch_hits.get(name, {})
        whole = any(r["file"] == name and r["kind"] == "file" for r in rules)
        if whole:
            print(f"{module:28s} {'':>13s} {'':>7s} {'':>13s} {'':>8s}  whole file")
            continue
        if not lines and not branches:
            # a module of wires and instances alone has no point to count
            if any(re.search(r"\balways\b|\?", text) for text in sources[name]):
                problems.append(f"{name}: no coverage data")
                print(f"{module:28s} {'no data':>13s}")
            else:
                print(f"{module:28s} {'':>13s} {'':>7s} {'':>13s} {'':>8s}  wiring only")
            continue
        line_hit = sum(1 for c in lines.values() if c)
        branch_hit = sum(1 for c in branches.values() if c)
        total_lines[0] += line_hit
        total_lines[1] += len(lines)
        total_branches[0] += branch_hit
        total_branches[1] += len(branches)
        note = ""
        if skipped_lines[name] or skipped_branches[name]:
            note = f"{len(skipped_lines[name])} lines, {skipped_branches[name]} branches"
        print(
            f"{module:28s} {line_hit:6d}/{len(lines):<6d} {percent(line_hit, len(lines)):>7s} "
            f"{branch_hit:6d}/{len(branches):<6d} {percent(branch_hit, len(branches)):>8s}  {note}"
        )
        for number in sorted(n for n, c in lines.items() if not c):
            uncovered.append(f"{name}:{number}: line  {sources[name][number - 1].strip()}")
        for (line, column, kind), count in sorted(branches.items()):
            if not count:
                uncovered.append(f"{name}:{line}: {kind:9s} {sources[name][line - 1].strip()}")

    print(
        f"{'total':28s} {total_lines[0]:6d}/{total_lines[1]:<6d} "
        f"{percent(*total_lines):>7s} {total_branches[0]:6d}/{total_branches[1]:<6d} "
        f"{percent(*total_branches):>8s}"
    )

    with open(args.uncovered, "w") as listing:
        listing.write("\n".join(uncovered) + "\n")
    with open(args.cover_points, "w") as listing:
        for label in sorted(users):
            listing.write(f"{users[label]:10d}  {label}\n")
    hit = sum(1 for c in users.values() if c)
    print(f"cover points: {hit} of {len(users)} hit")
    for label in sorted(users):
        if not users[label]:
            print(f"  missed {label}")
            problems.append(f"cover point {label} not hit")
    if not users:
        problems.append("no cover point in the data")

    for problem in problems:
        print(f"error: {problem}")

    results = []
    for metric, (hit, total) in (("line", total_lines), ("branch", total_branches)):
        value = 100.0 * hit / total if total else 0.0
        ok = total > 0 and value >= args.goal and not problems
        results.append(ok)
        print(f"{'PASS' if ok else 'FAIL'}  {metric} coverage {value:.1f}% (goal {args.goal:.0f}%)")
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
