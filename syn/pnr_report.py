#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout figures and pass or fail
# =============================================================================
import re
import sys
from pathlib import Path

logs, reports = Path(sys.argv[1]), Path(sys.argv[2])


def read(path):
    if not path.is_file():
        sys.exit(f"pnr_report: {path} is missing")
    return path.read_text()


def find(pattern, text, where):
    found = re.findall(pattern, text, re.M)
    if not found:
        sys.exit(f"pnr_report: no '{pattern}' in {where}")
    return found[-1]


figures = read(reports / "7_figures.txt")
route = read(logs / "5_2_route.log")

slacks = re.findall(r"^slack (\S+) (max|min) worst (\S+) total (\S+)$", figures, re.M)
corners = sorted({corner for corner, *_ in slacks})
if corners != ["BC", "WC"] or len(slacks) != 4:
    sys.exit("pnr_report: the figures do not give setup and hold of corners WC and BC")
resets = re.findall(r"^reset (\S+) (recovery|removal) (?:worst (\S+) failing (\d+)|none)$",
                    figures, re.M)
if sorted((corner, check) for corner, check, *_ in resets) != [
        ("BC", "recovery"), ("BC", "removal"), ("WC", "recovery"), ("WC", "removal")]:
    sys.exit("pnr_report: the figures do not give recovery and removal of corners WC and BC")
nets, unrouted = map(int, find(r"^nets (\d+) unrouted (\d+)$", figures, "7_figures.txt"))
cells, macros, area, core = find(r"^cells (\d+) macros (\d+) area (\S+) core (\S+)$",
                                 figures, "7_figures.txt")
violations = int(find(r"Number of violations = (\d+)", route, "5_2_route.log"))

failures = []
print(f"cells {cells}, macros {macros}, cell area {float(area):.0f} um2, "
      f"core {float(core):.0f} um2, utilization {100 * float(area) / float(core):.1f}%")
print(f"signal nets {nets}, unrouted {unrouted}")
print(f"router DRC violations {violations}")
if unrouted:
    failures.append(f"{unrouted} unrouted nets")
if violations:
    failures.append(f"{violations} DRC violations")
for corner, check, worst, total in slacks:
    name = "setup" if check == "max" else "hold"
    print(f"{corner} {name}: worst slack {float(worst):.1f} ps, total negative {float(total):.1f} ps")
    if float(worst) < 0:
        failures.append(f"negative {name} slack at {corner}")
# A unit without a timed path to a reset pin has lost its rst_ni constraint.
for corner, check, worst, failing in resets:
    if not worst:
        print(f"{corner} {check}: no path")
        failures.append(f"no {check} path at {corner}")
        continue
    print(f"{corner} {check}: worst slack {float(worst):.1f} ps, {failing} failing endpoints")
    if float(worst) < 0:
        failures.append(f"negative {check} slack at {corner}")

if failures:
    print("pnr: FAIL (" + ", ".join(failures) + ")")
    sys.exit(1)
print("pnr: PASS")
