#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants.tsv and run them against their tests.

draw appends rows, run applies each row to a copy of rtl/ and runs its test (or its
eqy proof), and mutate writes one row's changed file for a proof to read.
"""

import argparse
import json
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

TABLE = "dv/mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]
HEADER = [
    "# Deliberate test bugs: each row is a one-line fault that scripts/mutants.py applies to a copy",
    "# of rtl/ under build/mutants/, never to the design itself. Rows are appended by",
    "# 'scripts/mutants.py draw' and only leave the table when they do not build or their line is gone.",
]
WAIVER_LIMIT = 2
PROOF_TIMEOUT = 1800

DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|int|integer|genvar|input|output|inout|parameter|localparam|typedef|"
    r"module|endmodule|package|endpackage|import|function|endfunction|task|endtask|generate|"
    r"endgenerate|begin|end\b|endcase|else\s*(begin)?\s*$|default\s*:\s*(begin)?\s*$|always_ff|"
    r"always_comb|always_latch|always\b|initial|final|`|\)\s*;|\);|\(|\)|[a-z_]+\s*:\s*$|"
    r"struct|enum|union|}|assert|assume|cover|property|endproperty|sequence|endsequence|"
    r"for\b|foreach\b|\$(error|fatal|warning|info|display))"
)
ASSERTION_START = re.compile(r"\b(assert|assume|cover|property|sequence)\b")
RESET_IF = re.compile(r"\bif\s*\(\s*!\s*\w*rst\w*_n\s*\)")


def candidate_lines(path):
    """(line number, text, inside a reset branch) of the logic lines of one file."""
    out = []
    in_comment = in_assertion = in_reset = False
    checker_depth = 0
    for number, raw in enumerate(open(path).read().splitlines(), 1):
        # checker code that synthesis never sees
        if checker_depth == 0 and re.match(r"^\s*`ifndef\s+SYNTHESIS\b", raw):
            checker_depth = 1
            continue
        if checker_depth:
            if re.match(r"^\s*`if(n?def)\b", raw):
                checker_depth += 1
            elif re.match(r"^\s*`endif\b", raw):
                checker_depth -= 1
            elif re.match(r"^\s*`else\b", raw) and checker_depth == 1:
                checker_depth = 0
            continue
        text = raw
        if in_comment:
            if "*/" not in text:
                continue
            text, in_comment = text.split("*/", 1)[1], False
        if "/*" in text:
            text, _, tail = text.partition("/*")
            in_comment = "*/" not in tail
        text = text.split("//", 1)[0].rstrip()
        if in_assertion:
            in_assertion = not (";" in text or "endproperty" in text or "endsequence" in text)
            continue
        if ASSERTION_START.search(text) and not text.strip().startswith(("if", "else")):
            in_assertion = ";" not in text
            continue
        if RESET_IF.search(text):
            in_reset = True
        elif re.match(r"^\s*end\s+else\b|^\s*else\b", text):
            in_reset = False
        # generate blocks are structure, not logic
        if text.strip() and not DECLARATION.match(text) and not re.search(r"\bbegin\s*:\s*\w+", text):
            out.append((number, text, in_reset))
    return out


def split_target(text):
    """Split off the target of an assignment, so that operators apply to its right-hand side."""
    depth = 0
    for index, char in enumerate(text):
        depth += {"[": 1, "]": -1}.get(char, 0)
        if depth or char != "=" or index + 1 >= len(text) or text[index + 1] == "=":
            continue
        previous = text[index - 1] if index else ""
        if previous in "!=>":
            return "", text
        cut = index - 1 if previous == "<" else index
        # the target outside its brackets must be a plain name path
        outside, level = "", 0
        for target_char in text[:cut]:
            level += {"[": 1, "]": -1}.get(target_char, 0)
            if level == 0 and target_char not in "[]":
                outside += target_char
        outside = re.sub(r"^\s*assign\s+", "", outside)
        if re.fullmatch(r"\s*[\w.]+\s*", outside) and outside.split()[0] != "if":
            end = index + 1
            while end < len(text) and text[end] == " ":
                end += 1
            return text[:end], text[end:]
        return "", text
    return "", text


def outside_brackets(body, start):
    return body[:start].count("[") == body[:start].count("]")


def swap_first(text, pairs, guard=None):
    """Replace the leftmost first match of any pattern on the right-hand side."""
    head, body = split_target(text)
    best = None
    for old, new in pairs:
        for match in re.finditer(old, body):
            if guard and not guard(body, match.start()):
                continue
            if best is None or match.start() < best[0]:
                best = (match.start(), match.end(), new)
            break
    if best is None:
        return None
    start, end, new = best
    return head + body[:start] + new + body[end:]


def op_invert_condition(text, in_reset):
    match = re.search(r"\b(if|while)\s*\(", text)
    if not match or RESET_IF.search(text):
        return None
    open_at, depth = match.end() - 1, 0
    for index in range(open_at, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return text[:open_at + 1] + "!(" + text[open_at + 1:index] + ")" + text[index:]
    return None


def op_reset_value(text, in_reset):
    match = re.match(r"^(\s*[\w\[\]\.]+\s*<=\s*)(.+?)(\s*;.*)$", text) if in_reset else None
    if not match:
        return None
    flips = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0", "0": "1", "1": "0"}
    value = match.group(2)
    sized = re.fullmatch(r"(\d+)'([dhb])0+", value)
    if value in flips:
        value = flips[value]
    elif sized:
        value = f"{sized.group(1)}'{sized.group(2)}1"
    else:
        return None
    return match.group(1) + value + match.group(3)


def op_swap_ternary(text, in_reset):
    question = text.find("?")
    if question < 0 or text.count("?") != 1:
        return None
    depth, depth_at_q, colon = 0, None, None
    for index, char in enumerate(text):
        depth += 1 if char in "([{" else -1 if char in ")]}" else 0
        if index == question:
            depth_at_q = depth
        elif depth_at_q is not None and index > question and char == ":" and depth == depth_at_q:
            colon = index
            break
    if colon is None:
        return None
    end, depth = colon + 1, 0
    while end < len(text):
        char = text[end]
        if char in ")]}" and depth == 0 or char in ";," and depth == 0:
            break
        depth += 1 if char in "([{" else -1 if char in ")]}" else 0
        end += 1
    first, second = text[question + 1:colon].strip(), text[colon + 1:end].strip()
    if not first or not second or first == second:
        return None
    return text[:question + 1] + " " + second + " : " + first + text[end:]


# the fixed list, in the order in which draw tries them: name, class, fault
OPERATORS = [
    ("invert-condition", "control", op_invert_condition),
    ("eq-ne", "control", lambda t, r: swap_first(t, [(r"(?<![=!<>])==(?!=)", "!="), (r"!=(?!=)", "==")])),
    ("lt-le", "control", lambda t, r: swap_first(t, [(r"(?<![<=!>])<=", "<"), (r"(?<![<=])<(?![<=])", "<="),
                                                     (r"(?<![>=])>=", ">"), (r"(?<![>=-])>(?![>=])", ">=")])),
    ("add-sub", "data", lambda t, r: swap_first(
        t, [(r"(?<![+:])\+(?![+:=])", "-"), (r"(?<![-:])-(?![-:>=])", "+")], guard=outside_brackets)),
    ("and-or", "data", lambda t, r: swap_first(
        t, [(r"(?<![&|])&(?![&=])", "|"), (r"(?<![&|])\|(?![|=\->])", "&")])),
    ("land-lor", "control", lambda t, r: swap_first(t, [(r"&&", "||"), (r"\|\|", "&&")])),
    ("constant", "data", lambda t, r: None if r else swap_first(
        t, [(r"1'b0", "1'b1"), (r"1'b1", "1'b0"), (r"'0\b", "'1"), (r"'1\b", "'0")])),
    ("drop-not", "data", lambda t, r: None if RESET_IF.search(t) else swap_first(
        t, [(r"~(?!\^)", ""), (r"!(?!=)", "")])),
    ("reset-value", "control", op_reset_value),
    ("swap-ternary", "control", op_swap_ternary),
]


def read_table(path):
    rows = []
    for raw in open(path).read().splitlines() if os.path.exists(path) else []:
        cells = raw.split("\t")
        if not raw.strip() or raw.startswith("#") or cells == COLUMNS:
            continue
        if len(cells) != len(COLUMNS):
            raise SystemExit(f"error: {path}: row with {len(cells)} columns: {raw[:60]}")
        row = dict(zip(COLUMNS, cells))
        for key in ("old", "new"):
            row[key] = re.sub(r"\\(.)", lambda m: "\t" if m.group(1) == "t" else m.group(1), row[key])
        rows.append(row)
    return rows


def line_ranges(text):
    """Line numbers of a list of ranges such as 150-153,385."""
    numbers = set()
    for part in filter(None, re.split(r"[,\s]+", text)):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
        if not match:
            raise SystemExit(f"error: bad line range {part}")
        numbers.update(range(int(match.group(1)), int(match.group(2) or match.group(1)) + 1))
    return numbers


def draw(args):
    root = os.path.abspath(args.root)
    table = os.path.join(root, TABLE)
    if not args.unit or not args.test or not args.files or not args.count:
        raise SystemExit("error: draw needs --unit, --test, --files and --count")
    rows = read_table(table)
    taken = {(r["file"], r["line"]) for r in rows}
    next_id = max((int(r["id"][1:]) for r in rows if re.fullmatch(r"M\d+", r["id"])), default=0) + 1
    # a draw may be confined to the lines of a rule, by number or by text
    within = line_ranges(args.lines) if args.lines else None
    pattern = re.compile(args.match) if args.match else None
    candidates = {}
    for name in args.files:
        if not os.path.isfile(os.path.join(root, name)):
            raise SystemExit(f"error: no file {name}")
        for number, text, in_reset in candidate_lines(os.path.join(root, name)):
            if within is not None and number not in within:
                continue
            if pattern and not pattern.search(text):
                continue
            if (name, str(number)) not in taken:
                candidates[f"{name}:{number}"] = (name, number, in_reset)
    # shuf with a fixed random source, so a draw repeats exactly
    order = subprocess.run(["bash", "-c", f"shuf --random-source=<(yes {int(args.seed)})"],
                           input="\n".join(sorted(candidates)) + "\n", capture_output=True, text=True,
                           check=True).stdout.split()

    new_rows = []
    rotation = int(args.seed) % len(OPERATORS)
    for key in order:
        if len(new_rows) >= int(args.count):
            break
        name, number, in_reset = candidates[key]
        original = open(os.path.join(root, name)).read().splitlines()[number - 1]
        for step in range(len(OPERATORS)):
            operator, kind, fault = OPERATORS[(rotation + step) % len(OPERATORS)]
            mutated = fault(original, in_reset)
            if mutated is not None and mutated.strip() != original.strip():
                new_rows.append([f"M{next_id:03d}", args.unit, name, str(number), kind, operator,
                                 original.strip(), mutated.strip(), args.test, "new"])
                next_id += 1
                rotation += 1
                break
    if len(new_rows) < int(args.count):
        print(f"warning: only {len(new_rows)} applicable lines found", file=sys.stderr)
    with open(table, "a") as handle:
        if handle.tell() == 0:
            handle.write("\n".join(HEADER + ["\t".join(COLUMNS)]) + "\n")
        for row in new_rows:
            handle.write("\t".join(c.replace("\\", "\\\\").replace("\t", "\\t") for c in row) + "\n")
            print(f"{row[0]}  {row[2]}:{row[3]}  {row[5]}  {row[7]}")
    return 0


def mutate(row, source, target):
    """Write source with the row's fault to target; return None or why not."""
    if not row["file"].startswith("rtl/"):
        return f"{row['file']} is not under rtl/"
    if not os.path.isfile(source):
        return f"{row['file']} is gone"
    lines = open(source).read().split("\n")
    number = int(row["line"])
    matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
    if number - 1 in matches:
        index = number - 1
    elif len(matches) == 1:
        index = matches[0]
    elif not matches:
        return f"old text not found at {row['file']}:{number}"
    else:
        return f"old text found {len(matches)} times in {row['file']}, not at line {number}"
    lines[index] = lines[index][:len(lines[index]) - len(lines[index].lstrip())] + row["new"]
    if os.path.lexists(target):
        os.remove(target)
    open(target, "w").write("\n".join(lines))
    return None


def write_mutant(args):
    root = os.path.abspath(args.root)
    rows = [r for r in read_table(os.path.join(root, TABLE)) if r["id"] == args.id]
    if not rows:
        raise SystemExit(f"error: no row {args.id}")
    os.makedirs(args.out, exist_ok=True)
    why = mutate(rows[0], os.path.join(root, rows[0]["file"]),
                 os.path.join(args.out, os.path.basename(rows[0]["file"])))
    if why:
        raise SystemExit(f"error: {args.id}: {why}")
    return 0


def row_kind(row):
    """("waived", reason), ("equivalent", proof file) or ("test", "")."""
    for kind in ("waived", "equivalent"):
        if row["status"].startswith(kind + ":"):
            return kind, row["status"].split(":", 1)[1].strip()
    return "test", ""


def run_proof(root, proof, workdir, timeout):
    """Run one row's eqy proof from the repository root; return (outcome, reason)."""
    if not re.fullmatch(r"formal/eqy/[\w.-]+\.eqy", proof):
        return "unproved", f"proof {proof} is not a file formal/eqy/<name>.eqy"
    if not os.path.isfile(os.path.join(root, proof)):
        return "unproved", f"no proof file {proof}"
    if shutil.which("eqy") is None:
        return "unproved", "eqy is not on the path"
    shutil.rmtree(workdir, ignore_errors=True)
    os.makedirs(os.path.dirname(workdir), exist_ok=True)
    log = workdir + ".log"
    with open(log, "w") as handle:
        process = subprocess.Popen(["eqy", "-f", "-d", workdir, proof], cwd=root, stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            return "timeout", f"proof unfinished after {timeout} s ({log})"
    text = open(log).read()
    if code == 0 and "DONE (PASS, rc=0)" in text and os.path.exists(os.path.join(workdir, "PASS")):
        return "proved", f"{proof} passes"
    last = [line for line in text.splitlines() if "DONE" in line or "ERROR" in line]
    return "unproved", f"{proof} exit {code}: {last[-1].strip() if last else 'no result'} ({log})"


def run_test(root, test, out, timeout_cap, json_path):
    command = [sys.executable, os.path.join(os.path.dirname(os.path.abspath(__file__)), "run_tests.py"),
               "--root", root, "--out", out, "--tests", test, "-j", "1", "--json", json_path]
    if timeout_cap:
        command += ["--timeout-cap", str(int(timeout_cap))]
    with open(out + ".log", "w") as handle:
        subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT)
    try:
        data = json.load(open(json_path))
    except (OSError, ValueError):
        return "error", "runner wrote no results", 0.0
    if data["errors"]:
        return "error", data["errors"][0], 0.0
    result = data["results"].get(test)
    if result is None:
        return "error", f"no test named {test}", 0.0
    return result["status"], result["reason"], result["seconds"]


def run(args):
    root = os.path.abspath(args.root)
    table = os.path.join(root, TABLE)
    units = [u for u in re.split(r"[,\s]+", args.units) if u]
    ids = [i for i in re.split(r"[,\s]+", args.ids) if i]
    if not units and not ids:
        print("no unit selected for mutants (MUTANT_UNITS is empty)")
        print("0 passed, 0 failed")
        return 0
    if not os.path.exists(table):
        print(f"ERROR {TABLE} does not exist")
        print("0 passed, 1 failed")
        return 1
    rows = read_table(table)
    selected = [r for r in rows if (r["id"] in ids if ids else r["unit"] in units)]
    problems = [f"unit {u} has no rows" for u in units if not any(r["unit"] == u for r in rows)]
    problems += [f"no row {i}" for i in ids if not any(r["id"] == i for r in rows)]
    waived_all = [r for r in rows if row_kind(r)[0] == "waived"]
    if len(waived_all) > WAIVER_LIMIT:
        problems.append(f"{len(waived_all)} waived rows, at most {WAIVER_LIMIT} are allowed")
    problems += [f"{r['id']} waived without a reason" for r in waived_all if not row_kind(r)[1]]
    waived = [r for r in selected if row_kind(r)[0] == "waived"]
    selected = [r for r in selected if row_kind(r)[0] != "waived"]
    out = os.path.abspath(args.out) if args.out else os.path.join(root, "build", "mutants")
    os.makedirs(os.path.join(out, "baseline"), exist_ok=True)

    # the unmutated tests must pass first, or a kill means nothing
    baseline = {}
    for test in sorted({r["test"] for r in selected if row_kind(r)[0] == "test"}):
        folder = os.path.join(out, "baseline", test)
        status, reason, seconds = run_test(root, test, folder, 0, folder + ".json")
        baseline[test] = (status, seconds)
        print(f"baseline {test} {'passes' if status == 'pass' else f'{status}: {reason}'} ({seconds:.1f} s)",
              flush=True)

    lock = threading.Lock()
    outcomes = {}

    def work(row):
        start = time.monotonic()
        kind, proof = row_kind(row)
        copy = os.path.join(out, row["id"])
        if kind == "equivalent":
            outcome, reason = run_proof(root, proof, os.path.join(copy, "eqy"), args.proof_timeout)
        elif baseline[row["test"]][0] != "pass":
            outcome, reason = "baseline-fail", f"{row['test']} fails without the mutant"
        else:
            # rtl/ is copied, the rest of the tree linked beside it
            shutil.rmtree(copy, ignore_errors=True)
            shutil.copytree(os.path.join(root, "rtl"), os.path.join(copy, "rtl"), symlinks=True)
            for entry in set(os.listdir(root)) - {"rtl", "build", ".git"}:
                os.symlink(os.path.join(root, entry), os.path.join(copy, entry))
            why = mutate(row, os.path.join(root, row["file"]), os.path.join(copy, row["file"]))
            if why:
                outcome, reason = "gone", why
            else:
                # a mutant that hangs ends at ten times the clean run, at least a minute
                cap = max(60, 10 * baseline[row["test"]][1])
                status, reason, _ = run_test(copy, row["test"], os.path.join(copy, "test"), cap,
                                             os.path.join(copy, "result.json"))
                outcome = {"pass": "survived", "fail": "killed"}.get(status, status)
        outcomes[row["id"]] = outcome
        with lock:
            print(f"{outcome.upper():13} {row['id']} {row['unit']} {row['file']}:{row['line']} "
                  f"{row['operator']}  {reason}  {time.monotonic() - start:.1f} s", flush=True)

    for row in waived:
        print(f"{'WAIVED':13} {row['id']} {row['unit']} {row['file']}:{row['line']} "
              f"{row['operator']}  {row_kind(row)[1]}", flush=True)
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        list(pool.map(work, selected))

    with open(os.path.join(out, "results.tsv"), "w") as handle:
        handle.writelines(f"{row['id']}\t{outcomes[row['id']]}\n" for row in selected)
    if args.update:
        lines = open(table).read().splitlines()
        with open(table, "w") as handle:
            for raw in lines:
                cells = raw.split("\t")
                if len(cells) == len(COLUMNS) and cells[0] in outcomes \
                        and not re.match(r"(waived|equivalent):", cells[-1]):
                    raw = "\t".join(cells[:-1] + [outcomes[cells[0]]])
                handle.write(raw + "\n")

    for problem in problems:
        print(f"ERROR {problem}")
    killed = sum(1 for o in outcomes.values() if o in ("killed", "proved"))
    failed = len(outcomes) - killed + len(problems)
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--root", default=".")
    sub = parser.add_subparsers(dest="mode", required=True)
    one = sub.add_parser("draw")
    for name in ("unit", "test", "count"):
        one.add_argument(f"--{name}", default="")
    one.add_argument("--files", nargs="*", default=[])
    one.add_argument("--seed", default="1")
    one.add_argument("--lines", default="", help="draw only among these lines, such as 150-153,385")
    one.add_argument("--match", default="", help="draw only among lines that match this regular expression")
    two = sub.add_parser("run")
    two.add_argument("--units", default="")
    two.add_argument("--ids", default="")
    two.add_argument("--out", default="", help="output folder (default ROOT/build/mutants)")
    two.add_argument("--update", action="store_true", help="write each outcome to the status column")
    two.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    two.add_argument("--proof-timeout", type=int, default=PROOF_TIMEOUT,
                     help="seconds before an unfinished proof fails")
    three = sub.add_parser("mutate", help="write the file of one row with its fault, for a proof")
    three.add_argument("--id", required=True)
    three.add_argument("--out", required=True, help="folder for the changed file")
    args = parser.parse_args()
    return {"draw": draw, "mutate": write_mutant, "run": run}[args.mode](args)


if __name__ == "__main__":
    sys.exit(main())
