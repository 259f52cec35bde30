#!/usr/bin/env python3
"""Sign-off check of one finished OpenROAD flow run: prints the figures it reads and fails
when a report or a section is missing, a net is unrouted, the router left DRC violations,
or the worst setup or hold slack is negative at either corner."""
import glob
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def fail(reason):
    print(f"PNR FAILED: {reason}")
    sys.exit(1)


def read(path):
    if not os.path.isfile(path):
        fail(f"missing {path}")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def main():
    if len(sys.argv) != 3:
        fail("usage: check_reports.py <build folder> <design nickname>")
    build, design = sys.argv[1], sys.argv[2]
    logs = os.path.join(build, "logs", "asap7", design, "base")
    reports = os.path.join(build, "reports", "asap7", design, "base")

    # Router: the detailed router's own metric, written when it finishes.
    route = json.loads(read(os.path.join(logs, "5_2_route.json")))
    if "detailedroute__route__drc_errors" not in route:
        fail("5_2_route.json has no detailedroute__route__drc_errors")
    drc = int(route["detailedroute__route__drc_errors"])
    print(f"router DRC violations: {drc}")

    # Per-corner figures and routed nets, from the sign-off hook after the final report.
    figures = {}
    nets = None
    for line in read(os.path.join(reports, "ucs_signoff.rpt")).splitlines():
        words = line.split()
        if words[:1] == ["ucs_slack"] and len(words) == 5:
            figures[tuple(words[1:4])] = words[4]
        elif words[:1] == ["ucs_path"] and len(words) == 7:
            print(f"worst {words[2]} path ({words[3]}) at {words[1]}: {words[4]} -> {words[5]}, "
                  f"{words[6]} cells on the data path")
        elif words[:2] == ["ucs_nets", "signal"] and len(words) == 5:
            nets = (int(words[2]), int(words[4]))
        elif words[:1] in (["ucs_slack"], ["ucs_path"], ["ucs_nets"]):
            fail(f"unparsed line in ucs_signoff.rpt: {line}")
    if nets is None or nets[0] == 0:
        fail("ucs_signoff.rpt has no signal net count")
    print(f"signal nets: {nets[0]}, unrouted: {nets[1]}")

    slacks = {}
    for corner in CORNERS:
        for check in CHECKS:
            for scope in ("all", "reg2reg"):
                value = figures.get((corner, check, scope))
                if value is None or not re.fullmatch(r"-?\d+(\.\d+)?", value):
                    fail(f"no {scope} {check} slack at corner {corner} (read {value!r})")
                slacks[(corner, check, scope)] = float(value)
                print(f"worst {check} slack ({scope}) at {corner}: {value} ps")

    # The flow's own final metrics merge the corners; they must agree that nothing fails.
    final = json.loads(read(os.path.join(logs, "6_report.json")))
    keys = ("finish__timing__setup__ws", "finish__timing__hold__ws",
            "finish__timing__drv__max_slew", "finish__timing__drv__max_cap")
    for key in keys:
        if key not in final:
            fail(f"6_report.json has no {key}")
        print(f"{key}: {final[key]}")

    elapsed = 0.0
    for log in glob.glob(os.path.join(logs, "*.log")):
        for stamp in re.findall(r"Elapsed time: ([\d:.]+)\[h:\]min:sec", read(log)):
            fields = [float(part) for part in stamp.split(":")]
            elapsed += sum(value * 60**power for power, value in enumerate(reversed(fields)))
    if elapsed > 0:
        print(f"flow run time (sum of step times): {elapsed / 60:.1f} min")
    else:
        print("flow run time: no step time found in the logs")

    problems = []
    if drc > 0:
        problems.append(f"{drc} router DRC violations")
    if nets[1] > 0:
        problems.append(f"{nets[1]} unrouted nets")
    problems += [f"negative {c} slack ({w}) at {k}" for (k, c, w), v in slacks.items() if v < 0]
    problems += [f"{key} = {final[key]}" for key in keys[:2] if float(final[key]) < 0]
    problems += [f"{key} = {final[key]} violations" for key in keys[2:] if int(final[key]) > 0]
    if problems:
        fail("; ".join(problems))
    print(f"PNR PASSED {design}")


if __name__ == "__main__":
    main()
