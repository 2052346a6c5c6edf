#!/usr/bin/env python3
"""Coverage sign-off of rtl/*.sv from verilator_coverage's merged output.

Reads the data file that verilator_coverage merged from every run. Points are
keyed by source position only, so a module counts once however many tests and
parameter sets instantiate it (write-info's branch records are per instance).
Lines: every line a statement block or branch body spans. Branches: every decision
outcome (if, else, else-if, case item, both arms of ?:). Prints the per-file
table, the uncovered lines, the test-plan cover points, MEASURED and RESULT.
"""
import argparse
import os
import re
import sys
from collections import defaultdict

RTL_FILE = re.compile(r"^rtl/[^/]+\.sv$")


DECISIONS = {("branch", "if"), ("branch", "else"), ("branch", "cond_then"),
             ("branch", "cond_else"), ("line", "if"), ("line", "else"),
             ("line", "elsif"), ("line", "case")}


def read_points(path):
    """Merged data -> {(file, line, column, type, comment): hits}.

    The instance path and the parameterized module name are dropped from the
    key, so a point counts once per source position: a module is covered once,
    by whichever test and parameter set reaches it.
    """
    points = defaultdict(int)
    spans = {}
    entry = re.compile(r"^C '(.*)' (\d+)$")
    for raw in open(path, encoding="latin-1"):
        match = entry.match(raw.strip())
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        key = (fields.get("f", ""), int(fields.get("l", "0")), fields.get("n", ""),
               fields.get("t", ""), fields.get("o", ""))
        points[key] += int(match.group(2))
        spans.setdefault(key, fields.get("S", ""))
    return points, spans


def span_lines(span, line):
    """Verilator's S field: "12", "12-14" or "12-13,15"; the point's line if empty."""
    lines = set()
    for part in filter(None, span.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {line}


def sim_only_lines(source):
    """Lines inside `ifndef SYNTHESIS or `ifdef FORMAL regions (nesting kept)."""
    excluded = set()
    stack = []  # one flag per open conditional: does it open an excluded region?
    for number, text in enumerate(source, start=1):
        directive = text.strip()
        if re.match(r"`ifn?def\b", directive):
            opens = bool(re.match(r"`ifndef\s+SYNTHESIS\b|`ifdef\s+FORMAL\b", directive))
            stack.append(opens)
        inside = any(stack)
        if re.match(r"`endif\b", directive) and stack:
            stack.pop()
        if inside:
            excluded.add(number)
    return excluded


def read_exclusions(path):
    """`file | code on the line | reason`, one exclusion per line; a line
    ending in "begin" stands for its whole block."""
    entries = []
    for number, raw in enumerate(open(path), start=1):
        text = raw.rstrip("\n")
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in text.split(" | ")]
        if len(parts) != 3 or not all(parts):
            sys.exit(f"{path}:{number}: expected 'file | code | reason'")
        entries.append((number, parts[0], parts[1], parts[2]))
    return entries


def read_plan(path):
    """Test-plan rows: ``c_name`` in the first column, the file in the second."""
    plan = []
    row = re.compile(r"^``(c_\w+)``\s+``([\w/.]+)``")
    for raw in open(path):
        match = row.match(raw.strip())
        if match:
            plan.append((match.group(1), match.group(2)))
    return plan


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dat", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--line-min", type=float, required=True)
    parser.add_argument("--branch-min", type=float, required=True)
    parser.add_argument("--show", type=int, default=40, help="uncovered lines to list")
    args = parser.parse_args()
    problems = []

    # Runs: a failing run still gave its data, but only a known failure may fail.
    known = set()
    if os.path.exists(args.known):
        for raw in open(args.known):
            if raw.strip() and not raw.startswith("#"):
                known.add(raw.split()[0])
    for run in args.runs.split():
        result_file = os.path.join(args.results, run + ".result")
        result = open(result_file).read().strip() if os.path.exists(result_file) else "NOT RUN"
        if result != "PASS":
            note = "known issue" if run in known else "unexpected"
            print(f"run {run}: {result} ({note}); its coverage data is still merged")
            if run not in known:
                problems.append(f"run {run} {result}")

    points, spans = read_points(args.dat)
    rtl = sorted(set(key[0] for key in points if RTL_FILE.match(key[0])))
    if not rtl:
        sys.exit("coverage: no rtl/*.sv points in " + args.dat)
    line_hits = defaultdict(lambda: defaultdict(int))  # file -> {line: hits}
    branch_hits = defaultdict(dict)  # file -> {point key: hits}
    user = defaultdict(int)  # (file, cover point) -> hits
    for key, hits in points.items():
        name, line, _column, kind, comment = key
        if kind == "user":
            user[(name, comment)] += hits
            continue
        # A branch outcome with no body of its own (an absent else) spans no line.
        if kind == "line" or spans[key]:
            for covered in span_lines(spans[key], line):
                line_hits[name][covered] = max(line_hits[name][covered], hits)
        if (kind, comment) in DECISIONS:
            branch_hits[name][key] = hits

    # Exclusions: every one must match exactly one line of its file.
    by_file = defaultdict(dict)  # file -> {line: reason}
    for number, name, code, reason in read_exclusions(args.exclusions):
        if not os.path.exists(name):
            problems.append(f"exclusion {number}: no file {name}")
            continue
        lines = [i for i, text in enumerate(open(name), start=1) if code in text]
        if len(lines) != 1:
            problems.append(f"exclusion {number}: '{code}' matches {len(lines)} lines of {name}")
            continue
        first = lines[0]
        span = [first]
        # A line ending in "begin" excludes its whole block, to the matching end.
        if code.rstrip().endswith("begin"):
            source = open(name).read().splitlines()
            depth = 0
            for num in range(first, len(source) + 1):
                text = re.sub(r"//.*", "", source[num - 1])
                depth += len(re.findall(r"\bbegin\b", text)) - len(re.findall(r"\bend\b", text))
                span.append(num)
                if depth <= 0:
                    break
        for num in span:
            by_file[name][num] = reason

    rows = []
    uncovered = []
    total = [0, 0, 0, 0]  # lines hit, lines, branches hit, branches
    excluded_points = [0, 0, 0]  # sim-only lines, listed lines, listed branches
    for name in rtl:
        source = open(name).read().splitlines() if os.path.exists(name) else []
        sim_only = sim_only_lines(source)
        listed = by_file.get(name, {})
        lines_of = line_hits[name]
        counts = [0, 0, 0, 0]
        for num, hits in lines_of.items():
            if num in sim_only:
                excluded_points[0] += 1
                continue
            if num in listed:
                excluded_points[1] += 1
                continue
            counts[1] += 1
            counts[0] += hits > 0
        missed_branches = defaultdict(list)
        for (_name, num, _column, _kind, branch), hits in branch_hits[name].items():
            if num in sim_only:
                continue
            if num in listed:
                excluded_points[2] += 1
                continue
            counts[3] += 1
            counts[2] += hits > 0
            if hits == 0:
                missed_branches[num].append(branch)
        for num in sorted(set(n for n, h in lines_of.items() if h == 0 and n not in sim_only
                              and n not in listed) | set(missed_branches)):
            text = source[num - 1].strip() if num <= len(source) else ""
            what = "line" if lines_of.get(num, 1) == 0 else "branch " + "/".join(missed_branches[num])
            uncovered.append((name, num, what, text))
        rows.append((name, counts))
        for i in range(4):
            total[i] += counts[i]

    print()
    print(f"{'file':28} {'lines':>13} {'line %':>7} {'branches':>13} {'branch %':>8}")
    for name, counts in rows:
        print(f"{name:28} {counts[0]:>6}/{counts[1]:<6} {percent(counts[0], counts[1]):>6.1f}% "
              f"{counts[2]:>6}/{counts[3]:<6} {percent(counts[2], counts[3]):>7.1f}%")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    print(f"{'total':28} {total[0]:>6}/{total[1]:<6} {line_pct:>6.1f}% "
          f"{total[2]:>6}/{total[3]:<6} {branch_pct:>7.1f}%")
    print(f"excluded: {excluded_points[0]} assertion-section lines (`ifndef SYNTHESIS, `ifdef FORMAL), "
          f"{excluded_points[1]} lines and {excluded_points[2]} branches listed in {args.exclusions}")

    if uncovered:
        print(f"\nuncovered ({len(uncovered)} lines; first {min(args.show, len(uncovered))}, "
              "all in the annotated sources):")
        for name, num, what, text in uncovered[:args.show]:
            print(f"  {name}:{num}  {what:18}  {text[:80]}")

    # Test-plan cover points.
    plan = read_plan(args.plan)
    if not plan:
        problems.append("no cover points in the test plan")
    hit = 0
    missed = []
    for point, name in plan:
        count = user.get((name, point))
        if count is None:
            missed.append(f"{point} ({name}): not in the coverage data")
        elif count == 0:
            missed.append(f"{point} ({name}): never hit")
        else:
            hit += 1
    planned = set((name, point) for point, name in plan)
    extra = sorted(f"{point} ({name}) {count}" for (name, point), count in user.items()
                   if (name, point) not in planned and RTL_FILE.match(name))
    if extra:
        print(f"\ncover properties outside the test plan: {', '.join(extra)}")
    if missed:
        print("\ntest-plan cover points missed:")
        for text in missed:
            print("  " + text)

    if line_pct < args.line_min:
        problems.append(f"line coverage {line_pct:.1f}% < {args.line_min:g}%")
    if branch_pct < args.branch_min:
        problems.append(f"branch coverage {branch_pct:.1f}% < {args.branch_min:g}%")
    if missed:
        problems.append(f"{len(missed)} test-plan cover points missed")

    print()
    print(f"MEASURED coverage_line={line_pct:.1f}% coverage_branch={branch_pct:.1f}% "
          f"cover_points={hit}/{len(plan)}")
    verdict = "PASS" if not problems else "FAIL"
    print(f"RESULT coverage {verdict}" + (": " + "; ".join(problems) if problems else ""))
    return 0 if not problems else 1


if __name__ == "__main__":
    sys.exit(main())
