#!/bin/sh
# Layout report check

set -eu

if [ $# -ne 2 ]; then
  echo "usage: syn/pnr/check.sh WORK_HOME UNIT" >&2
  exit 2
fi

logs=$1/logs/asap7/marostica/$2
reports=$1/reports/asap7/marostica/$2
results=$1/results/asap7/marostica/$2

# Read the flow's metrics and reports, failing on any that is missing
python3 - "$logs" "$reports" "$results" "$2" <<'PYTHON'
import json
import os
import re
import sys

logs, reports, results, unit = sys.argv[1:5]
failed = []


def metrics(name):
    path = os.path.join(logs, name)
    if not os.path.exists(path):
        failed.append(f"missing {path}")
        return {}
    with open(path) as handle:
        return json.load(handle)


def value(table, key):
    if key not in table:
        failed.append(f"missing metric {key}")
        return None
    return table[key]


route = metrics("5_2_route.json")
finish = metrics("6_report.json")

# Routing: every net routed, no DRC violation
drc = value(route, "detailedroute__route__drc_errors")
log_path = os.path.join(logs, "5_2_route.log")
if not os.path.exists(log_path):
    failed.append(f"missing {log_path}")
elif "Design has unrouted nets" in open(log_path).read():
    failed.append("unrouted nets")
if drc is not None and drc != 0:
    failed.append(f"{drc} DRC violations")

# Timing over both corners
setup = value(finish, "finish__timing__setup__ws")
hold = value(finish, "finish__timing__hold__ws")
for name, slack in (("setup", setup), ("hold", hold)):
    if slack is not None and slack < 0:
        failed.append(f"negative {name} slack {slack:.0f} ps")

# Corner of each worst path, from the final report
corners = {}
report_path = os.path.join(reports, "6_finish.rpt")
if not os.path.exists(report_path):
    failed.append(f"missing {report_path}")
else:
    text = open(report_path).read()
    for title in ("report_tns", "report_wns", "report_worst_slack", "report_clock_skew",
                  "setup_violation_count", "hold_violation_count"):
        if not re.search(r"^finish " + title + r"\n", text, re.M):
            failed.append(f"no {title} section in {report_path}")
    for kind in ("min", "max"):
        section = re.search(r"report_checks -path_delay " + kind + r"\n-+\n(.*?)\n=====", text, re.S)
        corner = section and re.search(r"^Corner: (\w+)", section.group(1), re.M)
        if not corner:
            failed.append(f"no corner in the {kind} path section of {report_path}")
        else:
            corners[kind] = corner.group(1)

# Separate minimum and maximum delays on every data port, from the final constraints
netlist_path = os.path.join(results, "6_final.v")
sdc_path = os.path.join(results, "6_final.sdc")
for path in (netlist_path, sdc_path):
    if not os.path.exists(path):
        failed.append(f"missing {path}")
if os.path.exists(netlist_path) and os.path.exists(sdc_path):
    netlist = open(netlist_path).read()
    header = re.search(r"^module\s+" + re.escape(unit) + r"\b.*?^endmodule", netlist, re.S | re.M)
    ports = set()
    if header:
        # Count every bit of a bus, so that one bit without a delay is found
        for declaration in re.finditer(r"^\s*(?:input|output)\b([^;]*);", header.group(0), re.M):
            text = declaration.group(1)
            bus = re.search(r"\[(\d+):(\d+)\]", text)
            names = re.sub(r"\[[^]]*\]", " ", text).replace(",", " ").split()
            for name in names:
                if name in ("wire", "reg"):
                    continue
                if bus:
                    low, high = sorted((int(bus.group(1)), int(bus.group(2))))
                    ports.update(f"{name}[{bit}]" for bit in range(low, high + 1))
                else:
                    ports.add(name)
    if not ports:
        failed.append(f"no ports of {unit} in {netlist_path}")
    clocks = set()
    delays = {"min": set(), "max": set()}
    for line in open(sdc_path):
        targets = re.findall(r"\[get_ports \{([^}]*)\}\]", line)
        names = {name for target in targets for name in target.split()}
        if line.startswith("create_clock"):
            clocks |= names
        elif re.match(r"set_(input|output)_delay ", line):
            for kind in ("min", "max"):
                if f" -{kind} " in line or (" -min " not in line and " -max " not in line):
                    delays[kind] |= names
    for kind in ("min", "max"):
        missing = sorted(ports - clocks - delays[kind])
        if missing:
            failed.append(f"no {kind} delay on {len(missing)} ports ({', '.join(missing[:4])})")

cells = finish.get("finish__design__instance__count__stdcell")
area = finish.get("finish__design__instance__area")
print(
    f"pnr: {unit}: cells {cells} area {area} um2, DRC {drc}, setup slack {setup} ps "
    f"({corners.get('max')}), hold slack {hold} ps ({corners.get('min')})"
)
for reason in failed:
    print(f"pnr: {unit}: FAIL {reason}")
sys.exit(1 if failed else 0)
PYTHON
