#!/usr/bin/env python3
# Mutation sign-off: applies each one-line fault of mutants.tsv to its own copy of
# the repository, runs the named test run there and counts it killed only on a test
# failure; a survivor is resolved only by its eqy proof passing or by a written waiver.
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.dirname(os.path.dirname(HERE))

# The units of the first draw (kudu_llrf) and their kind; the top (wiring), the
# package and the storage wrapper are not drawn from.
UNIT_KIND = {
    "kudu_sequencer.sv": "control", "kudu_desc_fetch.sv": "control",
    "kudu_prefetch.sv": "control", "kudu_capture.sv": "control",
    "kudu_axi_master.sv": "control", "kudu_sample_timer.sv": "control",
    "kudu_fifo.sv": "control", "kudu_sync.sv": "control",
    "kudu_ctrl_path.sv": "datapath", "kudu_cmul.sv": "datapath",
    "kudu_mul.sv": "datapath", "kudu_round_sat.sv": "datapath",
    "kudu_iq_detector.sv": "datapath", "kudu_emulator.sv": "datapath",
    "kudu_detuning.sv": "datapath",
}
# The units of the companion draw and their kind, by what the unit does: sequencing,
# bank or set selection and trip decisions are control; arithmetic is datapath. The
# packages, the one-port RAM wrapper and the macro stub are not drawn from; a top
# that only wires its units gives no candidate lines.
COMPANION_KIND = {
    "kudu_vsum.sv": "datapath", "kudu_vsum_ctrl.sv": "control",
    "kudu_vsum_lane.sv": "datapath", "kudu_vsum_out.sv": "datapath",
    "kudu_predistort.sv": "datapath", "kudu_predistort_bank.sv": "control",
    "kudu_predistort_table.sv": "datapath", "kudu_predistort_interp.sv": "datapath",
    "kudu_predistort_apply.sv": "datapath", "kudu_predistort_mag.sv": "datapath",
    "kudu_interlock.sv": "control", "kudu_interlock_trip.sv": "control",
    "kudu_interlock_ratio.sv": "datapath", "kudu_interlock_square.sv": "datapath",
    "kudu_lsq.sv": "datapath", "kudu_lsq_ctrl.sv": "control",
    "kudu_lsq_mac.sv": "datapath", "kudu_lsq_acc.sv": "datapath",
    "kudu_detune_est.sv": "control", "kudu_detune_est_front.sv": "datapath",
    "kudu_detune_est_cordic.sv": "datapath", "kudu_detune_est_sums.sv": "datapath",
    "kudu_detune_est_acc.sv": "datapath", "kudu_detune_est_solve.sv": "datapath",
    "kudu_detune_est_div.sv": "datapath",
}
# The units of the pole and monitor draw. Each mixes sequencing with arithmetic, so a
# line's kind is that of what it drives: if and case lines decide, and an assignment or
# return is datapath when its target (or function) is one of the values below (the
# pole's iteration terms, directions, radius, results and coefficients; the monitor's
# stream data fields, squares, sums, peaks and count); valids, requests, flags, marks,
# strobes, modes, steps, the settle count and the statistics schedule are control.
POLE_MONITOR_KIND = {"kudu_pole.sv": "line", "kudu_monitor.sv": "line"}
POLE_MONITOR_DATAPATH = {
    "kudu_pole.sv": {
        "step_shift", "step_angle", "x_subtracts", "to_run",
        "sh_x_q", "sh_y_q", "sh_z_q", "ad_x_q", "ad_y_q", "ad_z_q", "ad_dx_q", "ad_dy_q",
        "ad_angle_q", "ad_sub_x_q", "ad_sub_y_q", "ad_sub_z_q",
        "sh_shift", "sh_dx", "sh_dy", "sh_z_nonneg",
        "x_sum_ext", "y_sum_ext", "z_sum_ext", "x_next", "y_next", "z_next",
        "radius_sum", "radius_src", "cand_dw", "launch_dw", "launch_z", "hyp_z",
        "x_inv_ext", "a_pre", "radius_q", "base_a_q", "base_b_q", "cand_a_q", "cand_b_q",
        "coef_a_q", "coef_b_q", "coef_a_o", "coef_b_o",
    },
    "kudu_monitor.sv": {
        "phase_code",
        "mon_u_re_q", "mon_u_im_q", "mon_v_re_q", "mon_v_im_q", "mon_index_q", "mon_phase_q",
        "square_op", "pair_sum", "shifted", "square_part_q", "drive_sq_q", "field_sq_q",
        "peak_drive_q", "peak_field_q", "emu_count_q",
        "mon_u_re_o", "mon_u_im_o", "mon_v_re_o", "mon_v_im_o", "mon_index_o", "mon_phase_o",
        "peak_drive_sq_o", "peak_field_sq_o", "emu_sat_count_o",
    },
}
FUNCTION = re.compile(r"^function\s+automatic\b.*?(\w+)\s*\(")
DECISION = re.compile(r"^(end\s+else\s+)?(if|case)\b")
TARGET = re.compile(r"^(assign\s+)?(\w+)")


def line_kind(name, code, function):
    """Kind of one candidate line of a unit whose kind goes by line."""
    if DECISION.match(code):
        return "control"
    target = function if code.startswith("return") else TARGET.match(code).group(2)
    return "datapath" if target in POLE_MONITOR_DATAPATH[name] else "control"


# Each section of mutants.tsv: its id prefix, its units, its draw's size and mix, and how
# many of its survivors a written reason alone may resolve. The reported faults (R) are not
# drawn: each is a fault once found to pass every test, kept with the run that now catches
# it, so it has no fixed size and no waiver.
SECTIONS = {
    "M": ("kudu_llrf", UNIT_KIND, {"control": 15, "datapath": 15}, 2),
    "C": ("companion", COMPANION_KIND, {"control": 5, "datapath": 5}, 2),
    "P": ("pole_monitor", POLE_MONITOR_KIND, {"control": 3, "datapath": 3}, 1),
    "R": ("reported", {**UNIT_KIND, **COMPANION_KIND, **POLE_MONITOR_KIND}, None, 0),
}
DECL = re.compile(r"^(logic|wire|reg|int|localparam|parameter|typedef|genvar|input|output|"
                  r"inout|function|endfunction|(\w+_pkg::)?\w+_[et]\s+\w)\b")
EXPR = re.compile(r"(<=|[^=!<>]=[^=]|\bif \(|\bcase \(|\breturn\b|\?)")

# A kill needs evidence of a test verdict in the run's output.
KILL_EVIDENCE = re.compile(r"^RESULT .*FAIL|Assertion failed|watchdog",
                           re.IGNORECASE | re.MULTILINE)


def candidates(units, blocks):
    """Lines a fault may be planted on: statements with an expression, outside
    the module header (parameter and port lists), outside `ifndef SYNTHESIS
    assertion blocks, not comments, not declarations, not instance connections,
    not elaboration-time parameter checks, and unique within their file.
    blocks, if given, keeps only the files whose name starts with one of them."""
    rows = []
    for name in sorted(units):
        if blocks and not any(name.startswith(block) for block in blocks):
            continue
        path = os.path.join(REPO, "rtl", name)
        text = open(path).read()
        in_header = in_assert = False
        function = ""
        for number, line in enumerate(text.splitlines(), 1):
            code = line.split("//")[0].strip()
            if FUNCTION.match(code):
                function = FUNCTION.match(code).group(1)
            if line.startswith("module "):
                in_header = True
            if in_header:
                in_header = not code.startswith(");")
                continue
            if code.startswith("`ifndef SYNTHESIS"):
                in_assert = True
            if in_assert:
                in_assert = not code.startswith("`endif")
                continue
            if not code or code.startswith("/*") or code.startswith("."):
                continue
            if DECL.match(code) or "$fatal" in code or "g_bad" in code:
                continue
            if not EXPR.search(code) or text.count(line.strip()) != 1:
                continue
            kind = line_kind(name, code, function) if units[name] == "line" else units[name]
            rows.append(f"rtl/{name}\t{kind}\t{number}\t{line.strip()}")
    print("\n".join(rows))


COLUMNS = ["id", "file", "old", "new", "kind", "run", "equivalent", "waiver"]
KINDS = ("control", "datapath")


def read_table(path):
    """Rows of mutants.tsv with the table's own consistency checks: each section's
    size and mix, rows on their section's units, one resolution at most per row, a
    named proof file that exists, and no more waivers than the requirement allows."""
    rows, problems = [], []
    for line in open(path):
        if line.startswith("#") or not line.strip():
            continue
        fields = line.rstrip("\n").split("\t")
        if fields[0] == "id":
            if fields != COLUMNS:
                sys.exit(f"mutants.tsv: header is {fields}, expected {COLUMNS}")
            continue
        if len(fields) < 6 or len(fields) > len(COLUMNS):
            sys.exit(f"mutants.tsv: bad row: {line!r}")
        row = dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields))))
        section = row["id"][:1]
        if section not in SECTIONS:
            problems.append(f"{row['id']}: id names no section ({', '.join(SECTIONS)})")
            continue
        row["section"] = section
        _title, units, _size, _waivable = SECTIONS[section]
        if row["kind"] not in KINDS:
            problems.append(f"{row['id']}: kind {row['kind']!r}")
        if os.path.basename(row["file"]) not in units:
            problems.append(f"{row['id']}: {row['file']} is not a unit of its section")
        if row["equivalent"] and row["waiver"]:
            problems.append(f"{row['id']}: both an equivalence proof and a waiver")
        if row["equivalent"] and not os.path.isfile(os.path.join(HERE, row["equivalent"])):
            problems.append(f"{row['id']}: proof file {row['equivalent']} missing")
        rows.append(row)
    ids = [r["id"] for r in rows]
    for dup in sorted(set(i for i in ids if ids.count(i) > 1)):
        problems.append(f"{dup}: id used twice")
    for section, (title, _units, size, waivable) in SECTIONS.items():
        for kind, count in (size or {}).items():
            drawn = sum(r["section"] == section and r["kind"] == kind for r in rows)
            if drawn != count:
                problems.append(f"{title}: {drawn} {kind} rows, the draw has {count}")
        waivers = sum(r["section"] == section and bool(r["waiver"]) for r in rows)
        if waivers > waivable:
            problems.append(f"{title}: {waivers} waivers, at most {waivable} allowed")
    return rows, problems


def copy_tree(dest):
    """The working tree without build output or git metadata."""
    if os.path.exists(dest):
        shutil.rmtree(dest)
    shutil.copytree(REPO, dest, symlinks=True,
                    ignore=lambda d, names: [n for n in names if d == REPO and n in ("build", ".git")])


def run_logged(cmd, cwd, log, timeout):
    with open(log, "w") as out:
        try:
            return subprocess.run(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return None


def build_and_run(work, run, timeout):
    """Returns (verdict, detail): pass, fail (with test evidence), build_error,
    timeout or fail_unclassified."""
    deps = subprocess.run(["make", "-s", "--no-print-directory", "BUILD=build",
                           f"mutants-print-deps", f"MUTANT_RUN={run}"], cwd=work,
                          capture_output=True, text=True).stdout.split()
    if not deps:
        return "build_error", f"run {run} unknown"
    build_log = os.path.join(work, "mutant_build.log")
    rc = run_logged(["make", "--no-print-directory", "BUILD=build"] + deps, work, build_log,
                    timeout)
    if rc != 0:
        return "build_error", build_log
    run_log = os.path.join(work, "mutant_run.log")
    rc = run_logged(["make", "--no-print-directory", "BUILD=build", f"run-{run}"], work, run_log,
                    timeout)
    if rc is None:
        return "timeout", run_log
    if rc == 0:
        return "pass", run_log
    evidence = KILL_EVIDENCE.search(open(run_log, errors="replace").read())
    if evidence:
        return "fail", evidence.group(0)
    return "fail_unclassified", run_log


def apply_fault(work, row):
    path = os.path.join(work, row["file"])
    text = open(path).read()
    found = text.count(row["old"])
    if found != 1:
        return f"old text found {found} times"
    open(path, "w").write(text.replace(row["old"], row["new"]))
    return ""


def prove_equivalent(gold, work, row, timeout):
    """Runs the row's eqy proof with @GOLD@ and @GATE@ set to the unmutated copy
    and the mutated one. Only a finished proof counts: eqy's PASS status with
    return code 0; a failed, undecided, timed-out or broken proof does not."""
    template = open(os.path.join(HERE, row["equivalent"])).read()
    config = os.path.join(work, "equivalent.eqy")
    open(config, "w").write(template.replace("@GOLD@", gold).replace("@GATE@", work))
    workdir = os.path.join(work, "eqy")
    log = os.path.join(work, "equivalent_eqy.log")
    rc = run_logged(["eqy", "-f", "-d", workdir, config], work, log, timeout)
    text = open(log, errors="replace").read()
    proved = rc == 0 and os.path.isfile(os.path.join(workdir, "PASS")) and "DONE (PASS, rc=0)" in text
    if proved:
        return True, f"eqy {row['equivalent']} PASS"
    outcome = "timeout" if rc is None else next(
        (s for s in ("FAIL", "UNKNOWN", "TIMEOUT", "ERROR") if os.path.isfile(os.path.join(workdir, s))), f"rc={rc}")
    return False, f"eqy {row['equivalent']} not proved ({outcome}, {log})"


def baseline(root, run, timeout):
    work = os.path.join(root, f"baseline_{run}")
    copy_tree(work)
    start = time.time()
    verdict, detail = build_and_run(work, run, timeout)
    return run, verdict, detail, time.time() - start


def mutant(root, gold, row, timeout):
    """Returns (row, status, detail, seconds). Status: killed (the named run
    fails with test evidence), equivalent (it passes and the row's eqy proof
    passes), waived (it passes and the row carries a written reason), survived
    (it passes and nothing resolves it) or error."""
    work = os.path.join(root, row["id"])
    copy_tree(work)
    problem = apply_fault(work, row)
    if problem:
        return row, "error", problem, 0.0
    start = time.time()
    verdict, detail = build_and_run(work, row["run"], timeout)
    detail = f"{verdict}: {detail}"
    if verdict == "fail":
        if row["equivalent"] or row["waiver"]:
            detail += " (killed, so its equivalence or waiver entry is stale)"
        return row, "killed", detail, time.time() - start
    if verdict != "pass":
        return row, "error", detail, time.time() - start
    if row["equivalent"]:
        proved, proof = prove_equivalent(gold, work, row, timeout)
        return row, "equivalent" if proved else "survived", proof, time.time() - start
    if row["waiver"]:
        return row, "waived", f"waiver: {row['waiver']}", time.time() - start
    return row, "survived", detail, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["candidates", "run"])
    parser.add_argument("--section", choices=["kudu_llrf", "companion", "pole_monitor"],
                        default="kudu_llrf",
                        help="candidates: which draw's units")
    parser.add_argument("--blocks", default="",
                        help="candidates: comma-separated file-name prefixes to keep (companion blocks)")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900, help="wall clock per build, run or proof")
    parser.add_argument("--only", default="", help="comma-separated mutant ids")
    args = parser.parse_args()
    if args.mode == "candidates":
        units = {"kudu_llrf": UNIT_KIND, "companion": COMPANION_KIND,
                 "pole_monitor": POLE_MONITOR_KIND}[args.section]
        candidates(units, [b for b in args.blocks.split(",") if b])
        return 0

    all_rows, problems = read_table(os.path.join(HERE, "mutants.tsv"))
    for problem in problems:
        print(f"ERROR mutants.tsv: {problem}", flush=True)
    rows = all_rows
    if args.only:
        wanted = args.only.split(",")
        unknown = sorted(set(wanted) - {r["id"] for r in rows})
        if unknown:
            sys.exit(f"unknown mutant ids: {','.join(unknown)}")
        rows = [r for r in rows if r["id"] in wanted]
    root = os.path.join(os.path.abspath(os.path.join(REPO, args.build)), "mutants")
    os.makedirs(root, exist_ok=True)
    errors = len(problems)

    # Every proof compares against one unmutated snapshot, taken with the copies.
    gold = os.path.join(root, "gold")
    copy_tree(gold)

    # The unmutated design must pass every run used, or a kill would mean nothing.
    runs = sorted({r["run"] for r in rows})
    good_runs = set()
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for run, verdict, detail, secs in pool.map(lambda r: baseline(root, r, args.timeout), runs):
            print(f"baseline {run:28s} {verdict} {secs:.0f}s", flush=True)
            if verdict == "pass":
                good_runs.add(run)
            else:
                print(f"  ERROR baseline does not pass: {detail}", flush=True)
    statuses = ("killed", "equivalent", "waived", "survived", "error")
    count = {s: {section: 0 for section in SECTIONS} for s in statuses}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        todo = [r for r in rows if r["run"] in good_runs]
        for row in rows:
            if row["run"] not in good_runs:
                count["error"][row["section"]] += 1
                print(f"{row['id']:5s} ERROR: baseline of {row['run']} does not pass", flush=True)
        # Rows with a proof take longest: they start first, results print in table order.
        futures = {r["id"]: pool.submit(mutant, root, gold, r, args.timeout)
                   for r in sorted(todo, key=lambda r: not r["equivalent"])}
        for row in todo:
            row, status, detail, secs = futures[row["id"]].result()
            count[status][row["section"]] += 1
            print(f"{row['id']:5s} {row['kind']:8s} {row['run']:24s} {status:10s} {secs:4.0f}s  {detail}",
                  flush=True)
    ok = errors == 0
    for section, (title, _units, _size, waivable) in SECTIONS.items():
        total = sum(r["section"] == section for r in rows)
        if not total:
            continue
        got = {s: count[s][section] for s in statuses}
        resolved = got["killed"] + got["equivalent"] + got["waived"]
        ok = ok and got["error"] == 0 and got["survived"] == 0 and resolved == total \
            and got["waived"] <= waivable
        print(f"MEASURED mutants_{title}_killed={got['killed']}/{total} equivalent={got['equivalent']} "
              f"waived={got['waived']} survivors={got['survived']} errors={got['error']}")
    total = len(rows)
    got = {s: sum(count[s].values()) for s in statuses}
    errors += got["error"]
    print(f"MEASURED mutants_killed={got['killed']}/{total} equivalent={got['equivalent']} "
          f"waived={got['waived']} survivors={got['survived']}")
    print(f"RESULT {'PASS' if ok else 'FAIL'} mutants: {got['killed']} killed, "
          f"{got['equivalent']} proved equivalent, {got['waived']} waived (at most 2 per draw, 1 in the pole and "
          f"monitor draw, none among the reported faults), "
          f"{got['survived']} unresolved survivors, {errors} errors")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
