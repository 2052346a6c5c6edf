#!/usr/bin/env python3
"""Coverage sign-off of rtl/*.sv from verilator_coverage's merged output.

Reads the data file that verilator_coverage merged from every run. Points are
keyed by source position only, so a module counts once however many tests and
parameter sets instantiate it (write-info's branch records are per instance).
Lines: every line a statement block or branch body spans. Branches: every decision
outcome (if, else, else-if, case item, both arms of ?:). Every rtl/*.sv that holds
a module must have points. Prints the per-file and per-top tables, the figures
before and after the listed exclusions, the uncovered lines, the test-plan cover
points, MEASURED and RESULT.
"""
import argparse
import glob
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


def conditional_lines(source):
    """Lines inside simulation-only regions (`ifndef SYNTHESIS, `ifdef FORMAL) and
    lines inside synthesis-only regions (`ifdef SYNTHESIS, the `else of `ifndef
    SYNTHESIS), nesting kept. The `else of `ifdef SYNTHESIS is the simulation view
    of the design (a RAM model), so it is neither."""
    sim_only, synth_only = set(), set()
    stack = []  # [region of the open conditional: "sim", "synth" or ""]
    for number, text in enumerate(source, start=1):
        directive = text.strip()
        opening = re.match(r"`(ifn?def)\s+(\w+)", directive)
        if opening:
            test, macro = opening.groups()
            region = ""
            if (test, macro) in (("ifndef", "SYNTHESIS"), ("ifdef", "FORMAL")):
                region = "sim"
            elif (test, macro) == ("ifdef", "SYNTHESIS"):
                region = "synth"
            stack.append([region, test, macro])
        elif re.match(r"`else\b", directive) and stack:
            region, test, macro = stack[-1]
            stack[-1][0] = "synth" if (test, macro) == ("ifndef", "SYNTHESIS") else ""
        inside = [entry[0] for entry in stack]
        if "sim" in inside:
            sim_only.add(number)
        if "synth" in inside:
            synth_only.add(number)
        if re.match(r"`endif\b", directive) and stack:
            stack.pop()
    return sim_only, synth_only


def simulated_module(source, synth_only):
    """True when the file declares a module outside a synthesis-only region."""
    return any(re.match(r"\s*module\s+\w", text) and number not in synth_only
               for number, text in enumerate(source, start=1))


def read_exclusions(path):
    """`file | code on the line | reason`, one exclusion per line; a line
    ending in "begin" stands for its whole block and a function's first line
    for the function; "anchor ... code" names the first line holding code after
    the one line holding anchor."""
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


def find_line(source, code):
    """The one line an exclusion's code names: the only line holding it, or, for
    "anchor ... code", the first line holding code after the only line holding
    anchor (for text that repeats, such as the same test in two functions)."""
    anchor, _, target = code.rpartition(" ... ")
    start = 0
    if anchor:
        anchors = [i for i, text in enumerate(source, start=1) if anchor in text]
        if len(anchors) != 1:
            return 0, f"anchor '{anchor}' matches {len(anchors)} lines"
        start = anchors[0]
        after = [i for i, text in enumerate(source, start=1) if i > start and target in text]
        return (after[0], "") if after else (0, f"'{target}' not found after its anchor")
    lines = [i for i, text in enumerate(source, start=1) if target in text]
    if len(lines) != 1:
        return 0, f"'{target}' matches {len(lines)} lines"
    return lines[0], ""


def read_plan(path):
    """Test-plan rows: ``c_name`` in the first column, the file in the second."""
    plan = []
    row = re.compile(r"^``(c_\w+)``\s+``([\w/.]+)``")
    for raw in open(path):
        match = row.match(raw.strip())
        if match:
            plan.append((match.group(1), match.group(2)))
    return plan


def read_tops():
    """Each top's file list rtl/<top>.f -> [rtl/*.sv in it]."""
    tops = {}
    for name in sorted(glob.glob("rtl/*.f")):
        files = [line.strip() for line in open(name) if line.strip().endswith(".sv")]
        tops[os.path.basename(name)[:-2]] = files
    return tops


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figures(counts):
    return (f"{counts[0]:>6}/{counts[1]:<6} {percent(counts[0], counts[1]):>6.1f}% "
            f"{counts[2]:>6}/{counts[3]:<6} {percent(counts[2], counts[3]):>7.1f}%")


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
    parser.add_argument("--compiled", default="", help="rtl/*.sv that some test binary compiles")
    parser.add_argument("--show", type=int, default=60, help="uncovered lines to list")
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
    measured = set(key[0] for key in points if RTL_FILE.match(key[0]))
    if not measured:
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

    # Every rtl/*.sv is measured: a file that holds a simulated module must be
    # compiled by some test binary. A compiled file may still have no points
    # (Verilator counts no line or branch of continuous assignments and instances).
    compiled = set(args.compiled.split())
    rtl = sorted(set(glob.glob("rtl/*.sv")) | measured)
    unmeasured = []
    for name in rtl:
        if name in measured:
            continue
        source = open(name).read().splitlines()
        _sim, synth = conditional_lines(source)
        if not simulated_module(source, synth):
            unmeasured.append(name + ": package or synthesis-only view, no run-time statements")
        elif name in compiled:
            unmeasured.append(name + ": compiled, no line or branch points "
                              "(continuous assignments and instances only)")
        else:
            problems.append(f"{name} is compiled by no test binary")
            unmeasured.append(name + ": compiled by no test binary")

    # Exclusions: every one must match exactly one line of its file.
    by_file = defaultdict(dict)  # file -> {line: reason}
    spans_of = []  # (exclusion number, file, lines)
    for number, name, code, reason in read_exclusions(args.exclusions):
        if not os.path.exists(name):
            problems.append(f"exclusion {number}: no file {name}")
            continue
        first, why = find_line(open(name).read().splitlines(), code)
        if not first:
            problems.append(f"exclusion {number}: {why} in {name}")
            continue
        code = code.split(" ... ")[-1]
        span = [first]
        source = open(name).read().splitlines()
        # A function's first line excludes the function, to its endfunction.
        if code.lstrip().startswith("function"):
            span = []
            for num in range(first, len(source) + 1):
                span.append(num)
                if source[num - 1].strip().startswith("endfunction"):
                    break
        # A line ending in "begin" excludes its whole block, to the matching end.
        if code.rstrip().endswith("begin"):
            depth = 0
            span = []
            for num in range(first, len(source) + 1):
                text = re.sub(r"//.*", "", source[num - 1])
                depth += len(re.findall(r"\bbegin\b", text)) - len(re.findall(r"\bend\b", text))
                span.append(num)
                if depth <= 0:
                    break
        for num in span:
            by_file[name][num] = reason
        spans_of.append((number, name, span))

    # An exclusion is needed only while one of its points goes unhit.
    for number, name, span in spans_of:
        hits = [line_hits[name][num] for num in span if num in line_hits[name]]
        hits += [h for (_n, num, _c, _k, _b), h in branch_hits[name].items() if num in span]
        if not hits:
            problems.append(f"exclusion {number}: no coverage point on its lines of {name}")
        elif min(hits) > 0:
            problems.append(f"exclusion {number}: every point on its lines of {name} is hit; not needed")

    rows = {}
    uncovered = []
    total = [0, 0, 0, 0]  # lines hit, lines, branches hit, branches (after exclusions)
    raw_total = [0, 0, 0, 0]  # the same before the listed exclusions
    excluded_points = [0, 0, 0]  # sim-only lines, listed lines, listed branches
    for name in rtl:
        if name not in measured:
            continue
        source = open(name).read().splitlines() if os.path.exists(name) else []
        sim_only, _synth = conditional_lines(source)
        listed = by_file.get(name, {})
        lines_of = line_hits[name]
        counts = [0, 0, 0, 0]
        raw = [0, 0, 0, 0]
        for num, hits in lines_of.items():
            if num in sim_only:
                excluded_points[0] += 1
                continue
            raw[1] += 1
            raw[0] += hits > 0
            if num in listed:
                excluded_points[1] += 1
                continue
            counts[1] += 1
            counts[0] += hits > 0
        missed_branches = defaultdict(list)
        for (_name, num, _column, _kind, branch), hits in branch_hits[name].items():
            if num in sim_only:
                continue
            raw[3] += 1
            raw[2] += hits > 0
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
        rows[name] = (counts, raw)
        for i in range(4):
            total[i] += counts[i]
            raw_total[i] += raw[i]

    print()
    print(f"{'file':34} {'lines':>13} {'line %':>7} {'branches':>13} {'branch %':>8}")
    for name, (counts, _raw) in rows.items():
        print(f"{name:34} {figures(counts)}")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    raw_line_pct = percent(raw_total[0], raw_total[1])
    raw_branch_pct = percent(raw_total[2], raw_total[3])
    print(f"{'total':34} {figures(total)}")
    print(f"{'total before the listed exclusions':34} {figures(raw_total)}")
    print(f"excluded: {excluded_points[0]} assertion-section lines (`ifndef SYNTHESIS, `ifdef FORMAL), "
          f"{excluded_points[1]} lines and {excluded_points[2]} branches listed in {args.exclusions}")
    for text in unmeasured:
        print(f"no points: {text}")

    # Per top: the files of its list; a file shared by several tops counts with
    # the points that any run reached, whichever top that run built.
    tops = read_tops()
    if tops:
        print()
        print(f"{'top (files of rtl/<top>.f)':34} {'lines':>13} {'line %':>7} {'branches':>13} {'branch %':>8}"
              "   before exclusions")
        for top, files in tops.items():
            after, before = [0, 0, 0, 0], [0, 0, 0, 0]
            for name in files:
                if name in rows:
                    for i in range(4):
                        after[i] += rows[name][0][i]
                        before[i] += rows[name][1][i]
            print(f"{top:34} {figures(after)}   {percent(before[0], before[1]):5.1f}% "
                  f"{percent(before[2], before[3]):5.1f}%")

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
        problems.append(f"{len(extra)} cover properties of rtl/*.sv not in the test plan")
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
          f"cover_points={hit}/{len(plan)} lines={total[0]}/{total[1]} branches={total[2]}/{total[3]} "
          f"before_exclusions_line={raw_line_pct:.1f}% before_exclusions_branch={raw_branch_pct:.1f}% "
          f"before_exclusions_lines={raw_total[0]}/{raw_total[1]} "
          f"before_exclusions_branches={raw_total[2]}/{raw_total[3]}")
    verdict = "PASS" if not problems else "FAIL"
    print(f"RESULT coverage {verdict}" + (": " + "; ".join(problems) if problems else ""))
    return 0 if not problems else 1


if __name__ == "__main__":
    sys.exit(main())
