#!/usr/bin/env python3
# One line per layout run

import os
import re
import sys

# Slack figures that must not be negative, with the check each one names.
# Every one is required, so a run that lacks one fails.
SLACKS = (("setup_wns_wc", "setup slack at WC"), ("setup_wns_bc", "setup slack at BC"),
          ("hold_wns_wc", "hold slack at WC"), ("hold_wns_bc", "hold slack at BC"),
          ("recovery_wns_wc", "recovery slack at WC"), ("recovery_wns_bc", "recovery slack at BC"),
          ("removal_wns_wc", "removal slack at WC"), ("removal_wns_bc", "removal slack at BC"))

FIGURES = ("cells", "macros", "unrouted_nets") + tuple(name for name, _ in SLACKS)

# Columns of the summary line and their headings
COLUMNS = (("setup_wns_wc", "setup WC"), ("setup_wns_bc", "setup BC"), ("hold_wns_wc", "hold WC"),
           ("hold_wns_bc", "hold BC"), ("recovery_wns_wc", "recov WC"), ("recovery_wns_bc", "recov BC"),
           ("removal_wns_wc", "remov WC"), ("removal_wns_bc", "remov BC"))


def read_run(work):
    top = os.path.basename(os.path.normpath(work))
    reports = os.path.join(work, "reports", "asap7", top, "base")
    row = {"unit": top, "problems": []}

    # Name the parameters of a run at reduced size
    params = os.path.join(work, "params.txt")
    if os.path.isfile(params) and open(params).read().strip():
        row["unit"] += " (" + open(params).read().strip() + ")"

    # Read the figures of the layout report
    layout = os.path.join(reports, "sbp_layout.rpt")
    figures = {}
    if os.path.isfile(layout):
        for line in open(layout):
            match = re.fullmatch(r"(\w+) (-?\d+(?:\.\d+)?)", line.strip())
            if not match:
                row["problems"].append(f"unparsed line in sbp_layout.rpt: {line.strip()}")
                continue
            figures[match.group(1)] = float(match.group(2))
    else:
        row["problems"].append("no sbp_layout.rpt")
    for name in FIGURES:
        if name not in figures:
            row["problems"].append(f"no {name} figure")
    row.update(figures)

    # Take the router's last DRC count and check it against its report
    log = os.path.join(work, "logs", "asap7", top, "base", "5_2_route.log")
    drc = os.path.join(reports, "5_route_drc.rpt")
    counts = re.findall(r"Number of violations = (\d+)\.", open(log).read()) if os.path.isfile(log) else []
    if not counts:
        row["problems"].append("no violation count in 5_2_route.log")
    elif not os.path.isfile(drc):
        row["problems"].append("no 5_route_drc.rpt")
    else:
        row["drc"] = int(counts[-1])
        listed = sum(1 for line in open(drc) if line.startswith("violation type"))
        if listed != row["drc"]:
            row["problems"].append(f"5_route_drc.rpt lists {listed} violations, the log {row['drc']}")

    # Judge the run
    # A missing figure is already a problem above, so only the figures that
    # are present are compared with their limits.
    failed = list(row["problems"])
    if "unrouted_nets" in row and row["unrouted_nets"] != 0:
        failed.append("unrouted nets")
    if "drc" in row and row["drc"] != 0:
        failed.append("router DRC violations")
    for name, check in SLACKS:
        if name in row and row[name] < 0:
            failed.append(check)
    row["result"] = "fail (" + ", ".join(failed) + ")" if failed else "pass"
    return row


def show(value, form):
    width = int(re.match(r"\d+", form).group(0))
    return "-".rjust(width) if value is None else format(value, form)


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: summary.py <layout work directory>...")
    print(f"{'unit':24} {'cells':>8} " + " ".join(f"{head:>9}" for _, head in COLUMNS) +
          f" {'DRC':>6} {'unrouted':>9}  result")
    passed = True
    for work in sys.argv[1:]:
        row = read_run(work)
        passed &= row["result"] == "pass"
        print(f"{row['unit']:24} {show(row.get('cells'), '8.0f')} " +
              " ".join(show(row.get(name), "9.1f") for name, _ in COLUMNS) +
              f" {show(row.get('drc'), '6d')} {show(row.get('unrouted_nets'), '9.0f')}  {row['result']}")
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
