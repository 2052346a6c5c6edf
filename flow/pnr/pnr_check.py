#!/usr/bin/env python3
"""Verdict on a finished layout, from the flow's metrics and the sign-off script's log: every net
routed, no router DRC violation, setup and hold slack non-negative at WC and BC on the stated
clock with every port constrained, -min port delays included, and hold met at the ports. A
missing report or figure is a failure, never a pass."""
import json
import re
import sys

CORNERS = ("WC", "BC")
CLOCK_PERIOD_PS = 2000.0
problems = []


def metric(path, key):
    try:
        with open(path) as handle:
            value = json.load(handle).get(key)
    except (OSError, ValueError) as err:
        problems.append(f"cannot read {path}: {err}")
        return None
    if value is None or isinstance(value, str):
        problems.append(f"{path}: no figure {key}")
        return None
    return value


log_dir, report_dir, signoff_log = sys.argv[1:4]

# The router's own count, and its last "Number of violations" line must agree with it.
drc = metric(f"{log_dir}/5_2_route.json", "detailedroute__route__drc_errors")
try:
    route_log = open(f"{log_dir}/5_2_route.log").read()
    counts = re.findall(r"Number of violations = (\d+)", route_log)
    if not counts:
        problems.append("5_2_route.log: no violation count")
    elif drc is not None and int(counts[-1]) != drc:
        problems.append(f"route log says {counts[-1]} violations, metrics say {drc}")
except OSError as err:
    problems.append(f"cannot read route log: {err}")
# Antenna violations are reported with the figures; the router repairs them and a release
# should show zero, but the sign-off rule named for make pnr is routing, DRC and slack.
antenna = metric(f"{log_dir}/5_2_route.json", "detailedroute__antenna__violating__nets")
# Global route: the last congestion report must show no overflow on any layer.
grt_overflow = None
try:
    grt_log = open(f"{log_dir}/5_1_grt.log").read()
    totals = re.findall(r"^Total\s+\d+\s+\d+\s+[0-9.]+%\s+(\d+)\s*/\s*(\d+)\s*/\s*(\d+)",
                        grt_log, re.M)
    if not totals:
        problems.append("5_1_grt.log: no congestion report")
    else:
        grt_overflow = int(totals[-1][2])
        if grt_overflow:
            problems.append(f"global route overflow {grt_overflow}")
except OSError as err:
    problems.append(f"cannot read global route log: {err}")
cells = metric(f"{log_dir}/6_report.json", "finish__design__instance__count__stdcell")
area = metric(f"{log_dir}/6_report.json", "finish__design__instance__area__stdcell")

# Per-corner slack and unrouted nets from the sign-off script on the final layout and SPEF.
try:
    signoff = open(signoff_log).read()
except OSError as err:
    signoff = ""
    problems.append(f"cannot read sign-off log: {err}")
if "KUDU parasitics spef" not in signoff:
    problems.append("sign-off did not time on the extracted SPEF")
if "KUDU done" not in signoff:
    problems.append("sign-off script did not finish")
for line in re.findall(r"^KUDU error .*$", signoff, re.M):
    problems.append(line)
# The specification's 500 MHz (ASAP7 times are in ps), never a relaxed clock.
clocks = re.findall(r"^KUDU clock (\S+) period ([0-9.]+)$", signoff, re.M)
if len(clocks) != 1 or float(clocks[0][1]) != CLOCK_PERIOD_PS:
    problems.append(f"clocks {clocks}: one clock of {CLOCK_PERIOD_PS:g} ps expected")
issues = re.search(r"^KUDU constraint_issues (\d+)$", signoff, re.M)
if issues is None:
    problems.append("no constraint check (port delays, unconstrained endpoints)")
elif int(issues.group(1)):
    problems.append(f"{issues.group(1)} constraint issues (KUDU constraint_issue lines in the log)")
slack = {}


def read_slack(line, key, what):
    """One slack line of the sign-off log into slack[key]; missing or negative is a problem."""
    found = re.search(rf"^KUDU {line} (-?[0-9.]+)$", signoff, re.M)
    if found is None:
        problems.append(f"no figure for the {what}")
        return
    slack[key] = float(found.group(1))
    if slack[key] < 0:
        problems.append(f"negative {what}: {found.group(1)} ps")


for corner in CORNERS:
    for check in ("setup", "hold"):
        read_slack(f"slack {corner} {check}", (corner, check), f"{check} slack at {corner}")
# Port hold: every data input and output has a -min delay in the final SDC (else the -max one
# bounds hold too and the check cannot fail), and the paths from and to the ports meet hold.
for kind in ("input", "output"):
    found = re.search(rf"^KUDU port_min_delay {kind} (\d+) of (\d+)$", signoff, re.M)
    if found is None or int(found.group(2)) == 0:
        problems.append(f"no count of {kind} ports with a -min delay")
    elif found.group(1) != found.group(2):
        problems.append(f"{kind} ports with a -min delay in the final SDC: "
                        f"{found.group(1)} of {found.group(2)}")
for corner in CORNERS:
    for ports in ("inputs", "outputs"):
        read_slack(f"port_hold {corner} {ports}", (corner, ports),
                   f"hold slack of the {ports} at {corner}")
nets = re.search(r"^KUDU nets signal (\d+) unrouted (\d+)$", signoff, re.M)
unrouted = None
if nets is None or int(nets.group(1)) == 0:
    problems.append("no routed-net count")
else:
    unrouted = int(nets.group(2))
if unrouted:
    problems.append(f"{unrouted} nets unrouted")
if drc:
    problems.append(f"{drc} router DRC violations (see {report_dir}/5_route_drc.rpt)")


def shown(value):
    return "missing" if value is None else f"{value}"


print(
    "MEASURED pnr_wns_wc={} pnr_wns_bc={} pnr_hold_wns_wc={} pnr_hold_wns_bc={} drc={} "
    "unrouted={} grt_overflow={} antenna_nets={} cells={} area={} (slack in ps, area in um^2)".format(
        shown(slack.get(("WC", "setup"))), shown(slack.get(("BC", "setup"))),
        shown(slack.get(("WC", "hold"))), shown(slack.get(("BC", "hold"))), shown(drc),
        shown(unrouted), shown(grt_overflow), shown(antenna), shown(cells), shown(area)))
print("MEASURED pnr_port_hold_in_wc={} pnr_port_hold_out_wc={} pnr_port_hold_in_bc={} "
      "pnr_port_hold_out_bc={} (ps)".format(*(shown(slack.get((corner, ports)))
                                              for corner in CORNERS
                                              for ports in ("inputs", "outputs"))))
for problem in problems:
    print(f"ERROR {problem}")
print(f"RESULT pnr_layout {'FAIL' if problems else 'PASS'}: {len(problems)} problems")
sys.exit(1 if problems else 0)
