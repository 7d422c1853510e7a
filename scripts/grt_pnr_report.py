#!/usr/bin/env python3
"""Layout sign-off, with timing per corner from OpenROAD on 6_final.odb and 6_final.spef"""

import argparse
import json
import os
import re
import subprocess
import sys
import tempfile
from pathlib import Path

DEFAULT_PERIOD = 3125.0
DEFAULT_CORNERS = ("WC", "BC")
OPENROAD_TIMEOUT = 3000

# The flow's own worst slack over every corner, for the cross-check
FLOW_SETUP_WS = "finish__timing__setup__ws"
FLOW_HOLD_WS = "finish__timing__hold__ws"
CELLS = "finish__design__instance__count__stdcell"
AREA = "finish__design__instance__area__stdcell"
UTILIZATION = "finish__design__instance__utilization__stdcell"
DRC_ERRORS = "detailedroute__route__drc_errors"

# Per-corner timing and routing count
# The flow's report_worst_slack and report_tns give only the worst over every corner, so both
# corners are timed again here. The load replays the flow's own Liberty reads and platform
# scripts from the final report's log, with the SPEF extracted by the flow.
TIMING_TCL = r"""
source $::env(GRT_LOAD_TCL)
report_units

puts "grt design [[ord::get_db_block] getName]"
foreach clock [all_clocks] {
  puts "grt clock [get_name $clock] [get_property $clock period]"
}

foreach corner $::env(GRT_CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set worst [sta::worst_slack -scene $corner $min_max]
    set total [sta::total_negative_slack -scene $corner $min_max]
    puts "grt slack $corner $check $worst $total"
  }
}

# Count signal nets with two or more pins and no wire
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts "grt unrouted_net [$net getName]"
    }
  }
}
puts "grt nets $nets $unrouted [design_is_routed]"

# Keep the worst paths of each corner for the log
foreach corner $::env(GRT_CORNERS) {
  foreach min_max {max min} {
    puts "== worst $min_max path at $corner"
    report_checks -scenes $corner -path_delay $min_max -format full_clock_expanded -fields {slew cap fanout}
  }
}
puts "grt end"
"""

NUMBER = r"-?(?:[0-9]+\.?[0-9]*(?:[eE][-+]?[0-9]+)?|inf)"


class Signoff:
    def __init__(self):
        self.failures = []
        self.rows = []

    def fail(self, reason):
        self.failures.append(reason)
        print(f"  miss: {reason}")

    def row(self, label, value):
        self.rows.append((label, value))


def read_text(path, signoff):
    if not path.is_file():
        signoff.fail(f"missing {path}")
        return None
    return path.read_text(errors="replace")


# Keep the last value of a repeated key, as a stage that runs twice writes it again
def read_metrics(path, signoff):
    text = read_text(path, signoff)
    if text is None:
        return {}
    try:
        pairs = json.loads(text, object_pairs_hook=lambda items: items)
    except json.JSONDecodeError as error:
        signoff.fail(f"unparsed {path}: {error}")
        return {}
    return dict(pairs)


def metric(metrics, key, path, signoff):
    value = metrics.get(key)
    if isinstance(value, (int, float)) and not isinstance(value, bool):
        return float(value)
    if metrics:
        signoff.fail(f"no number {key} in {path}")
    return None


# Rebuild the final report's load from its log, accepting only Liberty reads and sourced scripts
def write_load(log_text, results, load_path, corners, signoff):
    before, after = [], []
    stage = "liberty"
    liberty_corners = set()
    for line in log_text.splitlines():
        if stage == "liberty":
            match = re.fullmatch(r"read_liberty -corner (\S+) (\S+)", line)
            if match:
                liberty_corners.add(match.group(1))
                before.append(line)
            elif re.fullmatch(r"source \S+\.tcl", line):
                before.append(line)
            elif line.startswith("read_db "):
                stage = "design"
        elif stage == "design":
            if line.startswith("read_sdc "):
                stage = "platform"
        elif stage == "platform":
            if re.fullmatch(r"source \S+\.tcl", line):
                after.append(line)
            elif line.startswith("write_db "):
                stage = "done"
    if stage != "done":
        signoff.fail("final report log has no read_db, read_sdc and write_db in order")
        return False
    if liberty_corners != set(corners):
        found = " ".join(sorted(liberty_corners)) or "none"
        signoff.fail(f"flow read Liberty for corners {found}, expected {' '.join(corners)}")
        return False

    lines = [f"define_corners {' '.join(corners)}"] + before
    lines += [f"read_db {results / '6_final.odb'}", f"read_sdc {results / '6_final.sdc'}"] + after
    lines += ["set_propagated_clock [all_clocks]", f"read_spef {results / '6_final.spef'}"]
    load_path.write_text("\n".join(lines) + "\n")
    return True


def run_timing(load_path, corners, sta_log, signoff):
    script = load_path.with_name("timing.tcl")
    script.write_text(TIMING_TCL)
    environment = dict(os.environ, GRT_LOAD_TCL=str(load_path), GRT_CORNERS=" ".join(corners))
    command = ["openroad", "-no_init", "-no_splash", "-exit", str(script)]
    try:
        run = subprocess.run(command, env=environment, capture_output=True, text=True,
                             timeout=OPENROAD_TIMEOUT)
    except FileNotFoundError:
        signoff.fail("openroad not found")
        return None
    except subprocess.TimeoutExpired:
        signoff.fail(f"openroad timed out after {OPENROAD_TIMEOUT} s")
        return None
    output = run.stdout + run.stderr
    if sta_log:
        sta_log.parent.mkdir(parents=True, exist_ok=True)
        sta_log.write_text(output)
    if run.returncode != 0 or "grt end" not in run.stdout.splitlines():
        errors = [line for line in output.splitlines() if "ERROR" in line or line.startswith("Error")]
        signoff.fail(f"openroad exit {run.returncode}: {'; '.join(errors[-3:]) or 'no grt end line'}")
        return None
    return run.stdout


def parse_timing(output, corners, signoff):
    timing = {"clocks": {}, "slack": {}, "unrouted_names": []}
    for line in output.splitlines():
        if re.fullmatch(r" time 1ps", line):
            timing["unit"] = "ps"
        elif line.startswith(" time "):
            timing["unit"] = line.split()[1]
        if not line.startswith("grt "):
            continue
        words = line.split()
        if words[1] == "design" and len(words) == 3:
            timing["design"] = words[2]
        elif words[1] == "clock" and len(words) == 4 and re.fullmatch(NUMBER, words[3]):
            timing["clocks"][words[2]] = float(words[3])
        elif words[1] == "slack" and len(words) == 6 and all(re.fullmatch(NUMBER, w) for w in words[4:]):
            timing["slack"][(words[2], words[3])] = (float(words[4]), float(words[5]))
        elif words[1] == "unrouted_net" and len(words) == 3:
            timing["unrouted_names"].append(words[2])
        elif words[1] == "nets" and len(words) == 5 and all(w.isdigit() for w in words[2:]):
            timing["nets"] = (int(words[2]), int(words[3]), words[4] == "1")
        elif words[1] != "end":
            signoff.fail(f"unparsed openroad line: {line}")

    if timing.get("unit") != "ps":
        signoff.fail(f"time unit {timing.get('unit', 'not reported')}, expected 1ps")
    for corner in corners:
        for check in ("setup", "hold"):
            if (corner, check) not in timing["slack"]:
                signoff.fail(f"no {check} slack at {corner}")
    if "nets" not in timing:
        signoff.fail("no net count from openroad")
    return timing


def count_drc(text, path, signoff):
    count = len(re.findall(r"^\s*violation type:", text, re.MULTILINE))
    if count == 0 and text.strip():
        signoff.fail(f"unparsed {path}: text but no violation entry")
        return None
    return count


def print_table(signoff):
    width = max(len(label) for label, _ in signoff.rows)
    for label, value in signoff.rows:
        print(f"{label:<{width}}  {value}")


def show(value, unit):
    return "missing" if value is None else f"{value:.2f} {unit}"


def main():
    parser = argparse.ArgumentParser(description="Check the layout of make pnr for sign-off.")
    parser.add_argument("reports", type=Path, help="flow reports folder of the variant")
    parser.add_argument("logs", type=Path, help="flow logs folder of the variant")
    parser.add_argument("--results", type=Path, required=True, help="flow results folder of the variant")
    parser.add_argument("--period", type=float, default=DEFAULT_PERIOD, help="expected clock period in ps")
    parser.add_argument("--corners", default=" ".join(DEFAULT_CORNERS), help="corners to time")
    parser.add_argument("--sta-log", type=Path, help="file for the openroad output")
    args = parser.parse_args()

    corners = args.corners.split()
    results = args.results
    signoff = Signoff()
    print(f"layout sign-off of {args.reports}")

    # Read size and the flow's own summary
    print("reading the final report metrics")
    final_json = args.logs / "6_report.json"
    final = read_metrics(final_json, signoff)
    cells = metric(final, CELLS, final_json, signoff)
    area = metric(final, AREA, final_json, signoff)
    utilization = metric(final, UTILIZATION, final_json, signoff)
    flow_setup = metric(final, FLOW_SETUP_WS, final_json, signoff)
    flow_hold = metric(final, FLOW_HOLD_WS, final_json, signoff)

    # Read router violations from the metric and from the report
    print("reading the detailed route results")
    route_json = args.logs / "5_2_route.json"
    drc_metric = metric(read_metrics(route_json, signoff), DRC_ERRORS, route_json, signoff)
    drc_path = args.reports / "5_route_drc.rpt"
    drc_text = read_text(drc_path, signoff)
    drc_count = None if drc_text is None else count_drc(drc_text, drc_path, signoff)
    route_log = read_text(args.logs / "5_2_route.log", signoff)
    if route_log is not None and "Design has unrouted nets" in route_log:
        signoff.fail("detailed route log reports unrouted nets")

    # Time both corners on the final layout
    timing = None
    final_log_path = args.logs / "6_report.log"
    final_log = read_text(final_log_path, signoff)
    for name in ("6_final.odb", "6_final.sdc", "6_final.spef"):
        if not (results / name).is_file():
            signoff.fail(f"missing {results / name}")
            final_log = None
    if final_log is not None:
        with tempfile.TemporaryDirectory(prefix="grt_pnr_") as scratch:
            load_path = Path(scratch) / "load.tcl"
            if write_load(final_log, results, load_path, corners, signoff):
                print(f"timing {' and '.join(corners)} with openroad on {results / '6_final.odb'}")
                output = run_timing(load_path, corners, args.sta_log, signoff)
                if output is not None:
                    timing = parse_timing(output, corners, signoff)

    # Size
    signoff.row("design", timing.get("design", "missing") if timing else "missing")
    signoff.row("standard cells", "missing" if cells is None else f"{cells:.0f}")
    signoff.row("cell area", "missing" if area is None else f"{area:.1f} um^2")
    signoff.row("utilization", "missing" if utilization is None else f"{100 * utilization:.1f} %")

    # Clock
    if timing:
        clocks = timing["clocks"]
        if not clocks:
            signoff.fail("no clock in the final SDC")
        for name, period in sorted(clocks.items()):
            signoff.row(f"clock {name}", f"{period:.1f} ps (expected {args.period:.1f} ps)")
            if abs(period - args.period) > 0.01:
                signoff.fail(f"clock {name} period {period:.1f} ps, expected {args.period:.1f} ps")

    # Slack of each corner
    worst = {}
    for corner in corners:
        for check in ("setup", "hold"):
            slack = timing["slack"].get((corner, check)) if timing else None
            if slack is None:
                signoff.row(f"{corner} {check}", "missing")
                if not timing:
                    signoff.fail(f"no {check} slack at {corner}")
                continue
            slack_worst, slack_total = slack
            signoff.row(f"{corner} {check}", f"worst slack {slack_worst:9.2f} ps   TNS {slack_total:10.2f} ps")
            worst[check] = min(worst.get(check, float("inf")), slack_worst)
            if abs(slack_worst) >= 1e29:
                signoff.fail(f"no constrained {check} path at {corner}")
            if slack_worst < 0 or slack_total < 0:
                signoff.fail(f"negative {check} slack at {corner}: worst {slack_worst:.2f} ps, TNS {slack_total:.2f} ps")

    # Match the flow's worst over every corner
    complete = timing is not None and len(timing["slack"]) == 2 * len(corners)
    for check, flow_value in (("setup", flow_setup), ("hold", flow_hold)):
        if complete and flow_value is not None:
            if abs(worst[check] - flow_value) > 0.01 + 1e-5 * abs(flow_value):
                signoff.fail(f"{check} worst slack {worst[check]:.2f} ps over the corners differs from the "
                             f"flow's {flow_value:.2f} ps")
    signoff.row("flow worst slack", f"setup {show(flow_setup, 'ps')}   hold {show(flow_hold, 'ps')} (every corner)")

    # Routing
    if drc_metric is not None and drc_count is not None and drc_metric != drc_count:
        signoff.fail(f"{drc_path} lists {drc_count} violations, the route metric {drc_metric:.0f}")
    drc = drc_count if drc_count is not None else drc_metric
    signoff.row("DRC violations", "missing" if drc is None else f"{drc:.0f}")
    if drc is not None and drc > 0:
        signoff.fail(f"{drc:.0f} router DRC violations")
    if timing and "nets" in timing:
        nets, unrouted, routed = timing["nets"]
        signoff.row("unrouted nets", f"{unrouted} of {nets}")
        if unrouted:
            signoff.fail(f"{unrouted} unrouted nets: {' '.join(timing['unrouted_names'])}")
        if routed != (unrouted == 0):
            signoff.fail("design_is_routed disagrees with the unrouted net count")
        if nets == 0:
            signoff.fail("no signal net counted")
    else:
        signoff.row("unrouted nets", "missing")

    # Report
    print()
    print_table(signoff)
    print()
    if signoff.failures:
        print(f"sign-off FAIL, {len(signoff.failures)} misses:")
        for reason in signoff.failures:
            print(f"  {reason}")
        return 1
    print("sign-off PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
