#!/usr/bin/env python3
"""Summary table of the reduced-size layouts; exits 1 on any unmet or unread criterion."""
import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def timing(run, corner):
    log = run / f"signoff_{corner}.log"
    found = {}
    if log.exists():
        for line in log.read_text(errors="replace").splitlines():
            match = re.fullmatch(r"(setup|hold) (\w+) (-?[0-9.]+|INF|-?inf)", line.strip())
            if match and match.group(2) == corner:
                found[match.group(1)] = float(match.group(3))
    return found.get("setup"), found.get("hold")


# the flow's figures, each from the last step that reports it, because the repairs after an earlier
# step change its figures; a slack fails below zero and a count above zero
FLOW_FIGURES = [line.split(None, 3) for line in """
6_report           finish__timing__setup__ws                    slack  flow setup
6_report           finish__timing__hold__ws                     slack  flow hold
6_report           finish__timing__drv__setup_violation_count   count  setup ends
6_report           finish__timing__drv__hold_violation_count    count  hold ends
6_report           finish__timing__drv__max_slew                count  max slew
6_report           finish__timing__drv__max_cap                 count  max cap
6_report           finish__timing__drv__max_fanout              count  max fanout
5_2_route          detailedroute__route__drc_errors             count  route DRC
5_2_route          detailedroute__antenna__violating__nets      count  antenna nets
5_2_route          detailedroute__antenna__violating__pins      count  antenna pins
5_3_fillcell       design__violations                           count  placement
3_4_place_resized  placeopt__timing__drv__floating__nets        count  floating nets
3_4_place_resized  placeopt__timing__drv__floating__pins        count  floating pins
""".strip().splitlines()]

# table columns of the counts, each the sum of its figures
COUNT_COLUMNS = {
    "flow viol": ("setup ends", "hold ends", "max slew", "max cap", "max fanout", "placement",
                  "floating nets", "floating pins"),
    "route DRC": ("route DRC",),
    "antenna": ("antenna nets", "antenna pins"),
}

# reports that list each violation, empty when there is none
VIOLATION_REPORTS = ("5_route_drc.rpt", "drt_antennas.log")


def step_metrics(run, design, step):
    path = run / "flow" / "logs" / "asap7" / design / "base" / f"{step}.json"
    try:
        metrics = json.loads(path.read_text())
    except (OSError, ValueError):
        return None
    return metrics if isinstance(metrics, dict) else None


def flow_figures(run, design, problems):
    """The figures of FLOW_FIGURES by name, None where unread; each unmet or unread one is a problem."""
    metrics = {}
    figures = {}
    for step, key, kind, name in FLOW_FIGURES:
        if step not in metrics:
            metrics[step] = step_metrics(run, design, step)
            if metrics[step] is None:
                problems.append(f"{step}.json unread")
        if metrics[step] is None:
            figures[name] = None
            continue
        value = metrics[step].get(key)
        if isinstance(value, bool) or not isinstance(value, (int, float)) or math.isnan(value):
            problems.append(f"{name} unread")
            figures[name] = None
            continue
        if kind == "slack" and value < 0:
            problems.append(f"{name} {value:.2f} ps")
        elif kind == "count" and value > 0:
            problems.append(f"{name} {value:g}")
        figures[name] = value
    for name in VIOLATION_REPORTS:
        report = run / "flow" / "reports" / "asap7" / design / "base" / name
        if not report.exists():
            problems.append(f"{name} missing")
        elif report.read_text(errors="replace").strip():
            problems.append(f"{name} not empty")
    return figures


def step_status(path):
    """True for exit 0, False for another exit, None where the status was not kept."""
    status = first_word(path)
    return None if status is None else status == "0"


def synth_estimate(run):
    """The slack by the synthesis step's layout estimate, in ps, or None."""
    summary = run / "synth" / "summary.txt"
    if not summary.exists():
        return None
    for line in summary.read_text().splitlines():
        fields = line.split()
        if len(fields) == 2 and fields[0] == "slack_ps":
            try:
                return float(fields[1])
            except ValueError:
                return None
    return None


def unrouted_nets(run, top):
    """Signal nets of two or more pins with no wiring in the final DEF."""
    def_file = run / "flow" / "results" / "asap7" / top / "base" / "6_final.def"
    if not def_file.exists():
        return None
    text = def_file.read_text(errors="replace")
    section = re.search(r"^NETS \d+ ;(.*?)^END NETS", text, re.S | re.M)
    if not section:
        return None
    count = 0
    for net in section.group(1).split(";"):
        if not net.strip().startswith("-"):
            continue
        pins = len(re.findall(r"\(\s*\S+\s+\S+\s*\)", net.split("+")[0]))
        if pins >= 2 and not re.search(r"\+\s*(ROUTED|FIXED|COVER)", net):
            count += 1
    return count


def first_word(path):
    return path.read_text().split()[0] if path.exists() and path.read_text().split() else None


def unit_verdicts(run):
    """One row a proved unit of the synthesized netlist, or None where the table is missing or unread."""
    table = run / "equiv" / "synth" / "units.txt"
    if not table.exists():
        return None
    rows = []
    for line in table.read_text(errors="replace").splitlines():
        fields = line.split()
        if not fields:
            continue
        if len(fields) < 4 or not fields[3].isdigit():
            return None
        rows.append((fields[0], fields[1], fields[2], int(fields[3])))
    return rows or None


def synth_equivalence(run):
    """The verdict of the synthesis step, which holds only where every unit of it is equivalent."""
    rows = unit_verdicts(run)
    result = first_word(run / "equiv" / "synth" / "result.txt")
    if rows is None or result is None:
        return "unread", rows or []
    count = re.search(r"units=(\d+)", (run / "equiv" / "synth" / "result.txt").read_text())
    if not count or int(count.group(1)) > len(rows):
        return "units missing", rows
    undecided = [row for row in rows if row[2] != "equivalent"]
    if undecided:
        return undecided[0][2], rows
    return result, rows


def x_check(run):
    log = run / "xcheck.log"
    status = first_word(run / "xcheck.rc")
    if not log.exists() or status is None:
        return None
    text = log.read_text(errors="replace")
    return status == "0" and "TEST PASSED" in text and "TEST FAILED" not in text


def main():
    root = Path(sys.argv[1])
    tops = sys.argv[2:]
    if not tops:
        print("ERROR  no layout top given")
        return 1
    head = ["top", "cells", "estimate"]
    for corner in CORNERS:
        head += [f"setup {corner}", f"hold {corner}"]
    head += ["flow setup", "flow hold", *COUNT_COLUMNS, "unrouted", "equivalence", "X check", "result"]
    rows = []
    units = {}
    failed = 0
    for top in tops:
        run = root / top
        problems = []
        cells = None
        # a shipped build runs as lme_top, which its synthesis summary names
        design = None
        summary = run / "synth" / "summary.txt"
        if summary.exists():
            for line in summary.read_text().splitlines():
                if line.startswith("cells "):
                    cells = line.split()[1]
                if line.startswith("top "):
                    design = line.split()[1]
        if design is None:
            designs = [path.name for path in (run / "flow" / "logs" / "asap7").glob("*")]
            design = designs[0] if len(designs) == 1 else top

        # synthesis exit status and its layout estimate, then the layout's own exit status
        synth_ok = step_status(run / "synth" / "synth.rc")
        if synth_ok is not True:
            problems.append("synthesis " + ("status unread" if synth_ok is None else "failed"))
        estimate = synth_estimate(run)
        if estimate is None:
            problems.append("synthesis estimate unread")
        elif estimate < 0:
            problems.append(f"synthesis estimate {estimate:g} ps")
        layout_ok = step_status(run / "flow.rc")
        if layout_ok is not True:
            problems.append("layout " + ("status unread" if layout_ok is None else "failed"))
        row = [top, cells or "-", "-" if estimate is None else f"{estimate:g}"]

        for corner in CORNERS:
            setup, hold = timing(run, corner)
            for kind, value in (("setup", setup), ("hold", hold)):
                if value is None:
                    problems.append(f"{kind} {corner} unread")
                    row.append("-")
                else:
                    if value < 0:
                        problems.append(f"{kind} {corner} {value:.2f} ps")
                    row.append(f"{value:.2f}")

        figures = flow_figures(run, design, problems)
        for name in ("flow setup", "flow hold"):
            row.append("-" if figures[name] is None else f"{figures[name]:.2f}")
        for names in COUNT_COLUMNS.values():
            values = [figures[name] for name in names]
            row.append("-" if None in values else f"{sum(values):g}")
        unrouted = unrouted_nets(run, design)
        if unrouted is None:
            problems.append("unrouted unread")
        elif unrouted:
            problems.append(f"unrouted {unrouted}")
        row.append("-" if unrouted is None else str(unrouted))

        # the synthesized netlist against the RTL unit by unit, then the routed netlist against the
        # synthesized one
        synth_step, units[top] = synth_equivalence(run)
        steps = [synth_step, first_word(run / "equiv" / "layout" / "result.txt")]
        failed_steps = [step for step in steps if step != "equivalent"]
        equivalence = failed_steps[0] if failed_steps else "equivalent"
        if equivalence != "equivalent":
            problems.append(f"equivalence {equivalence or 'unread'}")
            bad = [unit for unit in units[top] if unit[2] != "equivalent"]
            if bad:
                problems.append(f"{len(bad)} of {len(units[top])} units not equivalent")
        row.append(equivalence or "-")
        xcheck = x_check(run)
        if xcheck is not True:
            problems.append("X check " + ("unread" if xcheck is None else "failed"))
        row.append({True: "pass", False: "fail", None: "-"}[xcheck])
        row.append("PASS" if not problems else "FAIL")
        rows.append(row)
        if problems:
            failed += 1
            print(f"FAIL   pnr {top}: " + ", ".join(problems))
        else:
            print(f"PASS   pnr {top}")

    widths = [max(len(str(r[i])) for r in rows + [head]) for i in range(len(head))]
    print()
    print("  ".join(h.ljust(w) for h, w in zip(head, widths)))
    for row in rows:
        print("  ".join(str(c).ljust(w) for c, w in zip(row, widths)))
    print("(slacks in ps: the estimate of synthesis, sign-off timing of the routed netlist and its parasitics")
    print(" at WC and BC, and the flow's own final timing; counts summed as in the failure lines)")
    for top in tops:
        print()
        if not units.get(top):
            print(f"units of {top}: none read")
            continue
        print(f"units of {top} (synthesized netlist against the RTL):")
        width = max(len(unit[0]) for unit in units[top])
        for cell, rtl, verdict, seconds in units[top]:
            print(f"  {cell.ljust(width)}  {rtl:<20}  {verdict:<12}  {seconds} s")
    print()
    print(f"{len(tops) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
