#!/bin/sh
# Layout report check

set -eu

if [ $# -ne 2 ]; then
  echo "usage: syn/pnr/check.sh WORK_HOME UNIT" >&2
  exit 2
fi

logs=$1/logs/asap7/marostica/$2
reports=$1/reports/asap7/marostica/$2

# Read the flow's metrics and reports, failing on any that is missing
python3 - "$logs" "$reports" "$2" <<'PYTHON'
import json
import os
import re
import sys

logs, reports, unit = sys.argv[1:4]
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
    for kind in ("min", "max"):
        section = re.search(r"report_checks -path_delay " + kind + r"\n-+\n(.*?)\n=====", text, re.S)
        corner = section and re.search(r"^Corner: (\w+)", section.group(1), re.M)
        if not corner:
            failed.append(f"no corner in the {kind} path section of {report_path}")
        else:
            corners[kind] = corner.group(1)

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
