#!/usr/bin/env python3
"""Check one layout run and print its summary line.

usage: check.py NAME HOW RUN_DIR SDC_FILE

Fails, naming the figure, on a missing report or figure, a line of the figures
files that cannot be parsed, an unrouted net, an open in the wiring, a DRC
violation of the router, negative setup or hold slack at either corner, a
clock whose period is not the SDC's, or a virtual clock of the port delays
that the layout left without the clock tree's latency.
"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class CheckError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise CheckError(f"missing {path.name}")
    return path.read_text()


def read_figures(path):
    figures = {}
    for line in read(path).splitlines():
        words = line.split()
        try:
            if words[0] in ("cells", "macros", "hold_buffers", "unrouted_nets", "wiring_faults"):
                figures[words[0]] = int(words[1])
            elif words[0] == "core_area_um2":
                figures[words[0]] = float(words[1])
            elif words[0] in ("setup_wns_ps", "hold_wns_ps", "clock_period_ps"):
                figures[(words[0], words[1])] = float(words[2])
            else:
                raise CheckError(f"unknown figure in {path.name}: {line!r}")
            if len(words) != (3 if words[0].endswith("_ps") else 2):
                raise ValueError
        except (IndexError, ValueError):
            raise CheckError(f"unparsed line in {path.name}: {line!r}") from None
    return figures


def sdc_period(path):
    match = re.search(r"^set clock_period (\S+)$", read(path), re.M)
    if not match:
        raise CheckError(f"no clock_period in {path.name}")
    return float(match.group(1))


def synth_cells(run_dir):
    line = read(run_dir / "synth" / "summary.txt").splitlines()[0]
    match = re.search(r", (\d+) cells,", line)
    if not match:
        raise CheckError(f"unparsed line in synth/summary.txt: {line!r}")
    return int(match.group(1))


def drc_count(run_dir):
    # The router's last count, and the report it writes (empty when clean)
    log = read(run_dir / "logs" / "5_2_route.log")
    counts = re.findall(r"Number of violations = (\d+)", log)
    if not counts:
        raise CheckError("no violation count in 5_2_route.log")
    report = read(run_dir / "reports" / "5_route_drc.rpt")
    listed = len(re.findall(r"^\s*violation type:", report, re.M))
    return max(int(counts[-1]), listed)


def unaligned_virtual_clocks(run_dir):
    # A virtual clock of the port delays must take the tree's arrival at the
    # registers as its early source latency, or every port's hold check
    # counts the whole tree as hold time.
    sdc = read(run_dir / "results" / "6_final.sdc")
    virtual = re.findall(r"^create_clock -name (\S+) -period \S+\s*$", sdc, re.M)
    early = dict(
        re.findall(r"^set_clock_latency -source -early (\S+) \[get_clocks \{(\S+)\}\]", sdc, re.M)
    )
    latency = {clock: float(value) for value, clock in early.items()}
    return [clock for clock in virtual if latency.get(clock, 0.0) <= 0.0]


def check(name, how, run_dir, sdc_file):
    figures = read_figures(run_dir / "reports" / "6_figures.txt")
    figures.update(read_figures(run_dir / "reports" / "6_wiring.txt"))
    for key in ["cells", "macros", "hold_buffers", "core_area_um2", "unrouted_nets", "wiring_faults"] + [
        (kind, corner) for kind in ("setup_wns_ps", "hold_wns_ps") for corner in CORNERS
    ]:
        if key not in figures:
            raise CheckError(f"missing figure {key}")
    for path in ("6_final.v", "6_final.def", "6_final.sdc", "6_final.spef"):
        if not (run_dir / "results" / path).is_file():
            raise CheckError(f"missing {path}")
    seconds = int(read(run_dir / "run_seconds.txt").split()[0])
    synthesized = synth_cells(run_dir)
    drc = drc_count(run_dir)

    faults = []
    period = sdc_period(sdc_file)
    clocks = [value for key, value in figures.items() if key[0] == "clock_period_ps"]
    if not clocks or any(clock != period for clock in clocks):
        faults.append(f"clock periods {clocks} differ from the SDC's {period}")
    for clock in unaligned_virtual_clocks(run_dir):
        faults.append(f"virtual clock {clock} without the clock tree's latency")
    if figures["unrouted_nets"]:
        faults.append(f"{figures['unrouted_nets']} unrouted nets")
    if figures["wiring_faults"]:
        faults.append(f"{figures['wiring_faults']} opens or dead ends in the wiring")
    if drc:
        faults.append(f"{drc} DRC violations")
    for kind in ("setup_wns_ps", "hold_wns_ps"):
        for corner in CORNERS:
            if figures[(kind, corner)] < 0:
                faults.append(f"{kind.split('_')[0]} slack {figures[(kind, corner)]} ps at {corner}")

    line = (
        f"{name:<16} {how:<44} cells {synthesized:>6} synthesized {figures['cells']:>6} routed "
        f"macros {figures['macros']:>2} hold buffers {figures['hold_buffers']:>5} "
        f"core {figures['core_area_um2']:>8.0f} um2 "
        f"setup WC {figures[('setup_wns_ps', 'WC')]:>7.1f} BC {figures[('setup_wns_ps', 'BC')]:>7.1f} ps "
        f"hold WC {figures[('hold_wns_ps', 'WC')]:>6.1f} BC {figures[('hold_wns_ps', 'BC')]:>6.1f} ps "
        f"DRC {drc} unrouted {figures['unrouted_nets']} wiring {figures['wiring_faults']} "
        f"time {seconds} s"
    )
    return line, faults


def main():
    if len(sys.argv) != 5:
        sys.exit(__doc__.strip().splitlines()[2])
    name, how, run_dir, sdc_file = sys.argv[1], sys.argv[2], Path(sys.argv[3]), Path(sys.argv[4])
    try:
        line, faults = check(name, how, run_dir, sdc_file)
    except CheckError as error:
        print(f"FAIL {name}: {error}")
        sys.exit(1)
    if faults:
        print(f"FAIL {line}: {'; '.join(faults)}")
        sys.exit(1)
    print(f"PASS {line}")


if __name__ == "__main__":
    main()
