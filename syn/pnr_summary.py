#!/usr/bin/env python3
"""Summary table of the reduced-size layouts; exits 1 on any unmet or unread criterion."""
import json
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


def route_drc(run, top):
    report = run / "flow" / "logs" / "asap7" / top / "base" / "5_2_route.json"
    if not report.exists():
        return None
    value = json.loads(report.read_text()).get("detailedroute__route__drc_errors")
    return int(value) if value is not None else None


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
    head = ["top", "cells"]
    for corner in CORNERS:
        head += [f"setup {corner}", f"hold {corner}"]
    head += ["route DRC", "unrouted", "equivalence", "X check", "result"]
    rows = []
    units = {}
    failed = 0
    for top in tops:
        run = root / top
        problems = []
        cells = None
        # a shipped build runs as lme_top, which its synthesis summary names
        design = top
        summary = run / "synth" / "summary.txt"
        if summary.exists():
            for line in summary.read_text().splitlines():
                if line.startswith("cells "):
                    cells = line.split()[1]
                if line.startswith("top "):
                    design = line.split()[1]
        row = [top, cells or "-"]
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
        drc = route_drc(run, design)
        unrouted = unrouted_nets(run, design)
        for name, value in (("route DRC", drc), ("unrouted", unrouted)):
            if value is None:
                problems.append(f"{name} unread")
            elif value:
                problems.append(f"{name} {value}")
            row.append("-" if value is None else str(value))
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
    print("(slacks in ps from the routed netlist and its parasitics)")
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
