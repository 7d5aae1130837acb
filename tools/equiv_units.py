#!/usr/bin/env python3
"""usage: tools/equiv_units.py TOP SYNTH_DIR NETLIST OUTDIR

eqcheck of a netlist whose units synthesis kept, one unit at a time, each against a reference of
its own RTL module at the parameters of its instance, and the top above them; only exit 0 of every
unit passes.
"""
import concurrent.futures
import gzip
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

VERDICTS = {0: "equivalent", 1: "different", 2: "no-answer"}
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+\s|[A-Za-z_][\w$]*)\s*\(", re.M)
BOX_NOTE = re.compile(r"^// (\S+): (\S+) #\((.*)\)\s*$", re.M)
PARAM = re.compile(r"\.(\w+)\((.*?)\)(?:, |$)")
LITERAL = re.compile(r"^(\d+)'(s?)([hdbo])([0-9a-fA-F_]+)$")


def fail(message):
    print(f"equiv-units: {message}", file=sys.stderr)
    sys.exit(1)


def split_modules(text):
    modules = {}
    for match in re.finditer(r"^module\s+([\w$]+)\s*\(.*?^endmodule\b", text, re.M | re.S):
        modules[match.group(1)] = match.group(0)
    return modules


def instances(body, types):
    """instance name -> module type, for instances of the given types"""
    found = {}
    for match in INSTANCE.finditer(body):
        kind, name = match.group(1), match.group(2).strip()
        if kind in types:
            found[name] = kind
    return found


def parameter_words(text):
    words = []
    for name, value in PARAM.findall(text):
        literal = LITERAL.match(value.strip())
        if literal:
            width, signed, base, digits = literal.groups()
            number = int(digits.replace("_", ""), {"h": 16, "d": 10, "b": 2, "o": 8}[base])
            if signed and number >> (int(width) - 1):
                number -= 1 << int(width)
            value = str(number)
        words.append(f"-G{name}={value}")
    return words


def liberty_files(folder):
    nldm = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "lib" / "NLDM"
    names = []
    for group in ("AO", "INVBUF", "OA", "SIMPLE"):
        names += sorted(nldm.glob(f"asap7sc7p5t_{group}_RVT_SS_nldm_*.lib.gz"))
    names += sorted(nldm.glob("asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib"))
    names += sorted(nldm.glob("fakeram7_*.lib")) + sorted(nldm.glob("fakeregfile_*.lib"))
    folder.mkdir(parents=True, exist_ok=True)
    written = []
    for lib in names:
        target = folder / lib.name.removesuffix(".gz")
        if not target.exists():
            if lib.suffix == ".gz":
                with gzip.open(lib, "rb") as source, open(target, "wb") as sink:
                    shutil.copyfileobj(source, sink)
            else:
                shutil.copy(lib, target)
        written.append(target.name)
    return written


class Unit:
    def __init__(self, cell, rtl, params):
        self.cell = cell
        self.rtl = rtl
        self.params = params
        self.folder = None
        self.result = "unread"
        self.seconds = 0.0
        self.note = ""


def write_reference(unit, sources, keep, folder, libs):
    boxes = [name for name in keep if name != unit.rtl]
    # the macros stay cells of their libraries, as in synthesis
    command = ["gatesyn", "ref", "--top", unit.rtl, "--boxes-by-parameters"]
    for lib in libs:
        command += ["--lib", str(lib)]
    for name in boxes:
        command += ["--blackbox", name]
    command += unit.params
    command += ["-o", str(folder / "in" / "ref.v"), "--findings", str(folder / "in" / "ref.found")]
    command += sources
    with open(folder / "ref.log", "w") as log:
        status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
    if status != 0 or not (folder / "in" / "ref.v").exists():
        raise RuntimeError(f"reference of {unit.rtl} not written, see {folder / 'ref.log'}")


def prepare(unit, modules, keep, sources, out, libs, libs_folder, stages):
    """writes reference, candidate and job of one unit; returns the kept units below it"""
    folder = out / unit.cell.replace("$", "_")
    shutil.rmtree(folder, ignore_errors=True)
    (folder / "in").mkdir(parents=True)
    folder = folder.resolve()
    unit.folder = folder
    write_reference(unit, sources, keep, folder, [libs_folder / name for name in libs])
    reference = (folder / "in" / "ref.v").read_text()
    boxes_file = folder / "in" / "ref.v.boxes"
    box_text = boxes_file.read_text() if boxes_file.exists() else ""

    # kept units below this one, by instance name on both sides
    notes = {name: (rtl, parameter_words(text)) for name, rtl, text in BOX_NOTE.findall(box_text)}
    box_types = set(re.findall(r"^module\s+([\w$]+)", box_text, re.M))
    box_rtl = {name: notes.get(name, (re.sub(r"__[0-9a-f]+$", "", name), []))[0] for name in box_types}
    golden_boxes = {inst: kind for inst, kind in instances(reference, box_types).items() if box_rtl[kind] in keep}
    body = modules[unit.cell]
    kept_cells = {name for name in modules if name != unit.cell}
    netlist_boxes = instances(body, kept_cells)
    if set(golden_boxes) != set(netlist_boxes):
        only_rtl = sorted(set(golden_boxes) - set(netlist_boxes))
        only_netlist = sorted(set(netlist_boxes) - set(golden_boxes))
        raise RuntimeError(f"kept instances differ: RTL alone {only_rtl[:4]}, netlist alone {only_netlist[:4]}")

    # the candidate is this module alone, with each kept instance named as its box in the reference
    def rename(match):
        kind, name = match.group(1), match.group(2).strip()
        if kind in kept_cells and name in golden_boxes:
            return match.group(0).replace(kind, golden_boxes[name], 1)
        return match.group(0)
    candidate = INSTANCE.sub(rename, body)
    (folder / "in" / "netlist.v").write_text(candidate + "\n")

    found = (folder / "in" / "ref.found").read_text() if (folder / "in" / "ref.found").exists() else ""
    golden_x = "dont_care" if re.search(r"^(x|undriven|full_case|parallel_case) ", found, re.M) else "free"
    boxes_in = ", 'in/ref.v.boxes'" if boxes_file.exists() else ""
    ports = re.search(r"^module\s+[\w$]+\s*\((.*?)\);", body, re.M | re.S).group(1)
    clock = "clock: ['i_clk']\n" if re.search(r"\bi_clk\b", ports) else ""
    # the stages of synthesis are of the whole design, so they guide a proof of a flat netlist alone
    hints = ""
    if stages is not None:
        shutil.copytree(stages, folder / "in" / "stages")
        hints = "hints: ['in/stages']\n"
    rss = os.environ.get("EQUIV_RSS_GB")
    job = (
        f"input_paths:\n  - ['in/ref.v'{boxes_in}]\n  - ['in/netlist.v'{boxes_in}]\n"
        f"verilog_design1_top: '{unit.rtl}'\nverilog_design2_top: '{unit.cell}'\n"
        f"liberty_files: [{', '.join(repr('libs/' + name) for name in libs)}]\n"
        f"mode: replace\ngolden_x: {golden_x}\ncoarse_cells: true\n{hints}{clock}"
        f"threads: {os.environ.get('EQUIV_THREADS', '1')}\n"
        f"budget_wall_s: {os.environ.get('EQUIV_UNIT_BUDGET_S', '1800')}\n"
        + (f"budget_rss_gb: {rss}\n" if rss else "")
        + "report_json: 'report.json'\nlog_file: 'check.log'\n"
    )
    (folder / "job.yaml").write_text(job)
    unit.note = f"golden_x={golden_x}"
    return [Unit(netlist_boxes[inst], box_rtl[golden_boxes[inst]],
                 notes.get(golden_boxes[inst], ("", []))[1]) for inst in sorted(netlist_boxes)]


def prove(unit, libs_folder):
    # the checker refuses links and inputs in its own folder, so the libraries sit one folder below
    libs = unit.folder / "libs"
    if not libs.exists():
        libs.mkdir()
        for lib in libs_folder.iterdir():
            os.link(lib, libs / lib.name)
    start = time.monotonic()
    with open(unit.folder / "equiv.log", "w") as log:
        status = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=unit.folder,
                                stdout=log, stderr=subprocess.STDOUT).returncode
    unit.seconds = time.monotonic() - start
    unit.result = VERDICTS.get(status, f"refused-{status}")
    (unit.folder / "result.txt").write_text(f"{unit.result} {unit.note}\n")
    shutil.rmtree(libs, ignore_errors=True)
    return unit


def main():
    if len(sys.argv) != 5:
        fail("usage: equiv_units.py TOP SYNTH_DIR NETLIST OUTDIR")
    top, synth, netlist, out = sys.argv[1], Path(sys.argv[2]), Path(sys.argv[3]), Path(sys.argv[4])
    if shutil.which("eqcheck") is None or shutil.which("gatesyn") is None:
        fail("eqcheck or gatesyn is not on PATH")
    if not os.environ.get("FLOW_HOME"):
        fail("FLOW_HOME is not set")
    for need in (netlist, synth / "keep.txt", synth / "filelist.txt", synth / "params.txt"):
        if not need.exists():
            fail(f"missing {need}")
    keep = (synth / "keep.txt").read_text().split()
    sources = ["-f", (synth / "filelist.txt").read_text().strip()]
    params = (synth / "params.txt").read_text().split()
    modules = split_modules(netlist.read_text())
    stages = synth / "stages" if len(modules) == 1 and (synth / "stages").is_dir() else None
    if top not in modules:
        fail(f"no module {top} in {netlist}")

    shutil.rmtree(out, ignore_errors=True)
    out.mkdir(parents=True)
    out = out.resolve()
    libs_folder = out / "libs"
    libs = liberty_files(libs_folder)

    # every kept module of the netlist once, from the top down
    units, queue, seen, broken = [], [Unit(top, top, params)], set(), []
    while queue:
        unit = queue.pop(0)
        if unit.cell in seen:
            continue
        seen.add(unit.cell)
        units.append(unit)
        try:
            queue += prepare(unit, modules, keep, sources, out, libs, libs_folder, stages)
        except (RuntimeError, OSError, AttributeError) as error:
            unit.result = "refused"
            unit.note = str(error).replace("\n", " ")
            broken.append(unit)
    unproved = set(modules) - seen
    if unproved:
        print(f"equiv-units: modules of the netlist outside every proof: {sorted(unproved)[:8]}", file=sys.stderr)

    jobs = max(1, int(os.environ.get("EQUIV_JOBS", "1")))
    ready = [unit for unit in units if unit not in broken]
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for unit in pool.map(lambda u: prove(u, libs_folder), ready):
            print(f"equiv-units: {unit.cell} ({unit.rtl}) {unit.result} in {unit.seconds:.0f} s")
    shutil.rmtree(libs_folder, ignore_errors=True)

    with open(out / "units.txt", "w") as table:
        for unit in units:
            table.write(f"{unit.cell} {unit.rtl} {unit.result} {unit.seconds:.0f} {' '.join(unit.params) or '-'}"
                        f"{' # ' + unit.note if unit.result == 'refused' else ''}\n")
        for name in sorted(unproved):
            table.write(f"{name} - unproved 0 -\n")
    failed = [unit for unit in units if unit.result != "equivalent"] + sorted(unproved)
    verdict = "equivalent" if not failed else (failed[0].result if isinstance(failed[0], Unit) else "unproved")
    (out / "result.txt").write_text(f"{verdict} units={len(units)} failed={len(failed)}\n")
    print(f"equiv-units: {top} {verdict}, {len(units)} units, {len(failed)} not equivalent, see {out / 'units.txt'}")
    return 0 if not failed else 1


if __name__ == "__main__":
    sys.exit(main())
