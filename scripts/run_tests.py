#!/usr/bin/env python3
"""Run the unit and top-level tests listed in dv/tests.d/*.list.

Every list line names a test, its testbench top, a file list, a seed and
optional tokens (+plusarg, -GPARAM=value, randinit=MODULE, timeout=SECONDS).
The team simulator is reached only through command templates given on the
command line or in the environment (LME_SIM_RUN, LME_SIM_ELAB, LME_SIM_PARAM,
LME_SIM_RANDINIT, LME_SIM_CACHE). The other simulator is Verilator, which
compiles once per testbench top, file list and parameter set.
"""

import argparse
import fnmatch
import hashlib
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

DEFAULT_TIMEOUT = 600
COSTLIEST_SHOWN = 10

# a run fails on any of these lines, whatever its exit code
FAILURE_LINE = re.compile(
    r"^\s*(\[[^\]]*\]\s*)?%?(ERROR|FATAL|Error|Fatal)\b[-:\[ ]"
    r"|TEST FAILED"
    r"|[Aa]ssertion failed"
)
PASS_LINE = re.compile(r"^\s*TEST PASSED\b", re.M)


class ListError(Exception):
    pass


class Test:
    def __init__(self, name, top, filelist, seed, where):
        self.name = name
        self.top = top
        self.filelist = filelist
        self.seed = seed
        self.where = where
        self.plusargs = []
        self.params = []
        self.randinit = []
        self.timeout = DEFAULT_TIMEOUT


def parse_list(path, root):
    tests = []
    errors = []
    rel = os.path.relpath(path, root)
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].split()
            if not line:
                continue
            where = f"{rel}:{number}"
            try:
                tests.append(parse_line(line, where))
            except ListError as err:
                errors.append(f"{where}: {err}")
    return tests, errors


def parse_line(words, where):
    if len(words) < 4:
        raise ListError("expected <test-name> <tb-top-module> <file-list> <seed> [tokens...]")
    name, top, filelist, seed = words[:4]
    if not re.fullmatch(r"[A-Za-z0-9_.-]+", name):
        raise ListError(f"bad test name '{name}'")
    if not re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", top):
        raise ListError(f"bad top module '{top}'")
    if not seed.isdigit():
        raise ListError(f"seed '{seed}' is not a non-negative integer")
    test = Test(name, top, filelist, int(seed), where)
    for token in words[4:]:
        if token.startswith("+") and len(token) > 1:
            test.plusargs.append(token)
        elif re.fullmatch(r"-G[A-Za-z_][A-Za-z0-9_]*=\S+", token):
            param, value = token[2:].split("=", 1)
            test.params.append((param, value))
        elif re.fullmatch(r"randinit=[A-Za-z_][A-Za-z0-9_$]*", token):
            test.randinit.append(token.split("=", 1)[1])
        elif re.fullmatch(r"timeout=[0-9]+", token):
            test.timeout = int(token.split("=", 1)[1])
            if test.timeout == 0:
                raise ListError("timeout must be positive")
        else:
            raise ListError(f"unknown token '{token}'")
    return test


def parse_known(path):
    known = {}
    if not os.path.exists(path):
        return known, []
    errors = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text, _, reason = raw.partition("#")
            words = text.split()
            if not words:
                continue
            if len(words) != 1 or not reason.strip():
                errors.append(f"{path}:{number}: expected '<test-name> # reason'")
                continue
            known[words[0]] = reason.strip()
    return known, errors


def expand_filelist(path, root, seen=None):
    """Return the words of a file list with every path made absolute.

    Paths in a list count from the repository root (-f) or from the list's
    own folder (-F), so a copy of the tree can be tested by changing root.
    """
    seen = seen or []
    if not os.path.isfile(path):
        raise ListError(f"missing file list {os.path.relpath(path, root)}")
    if path in seen:
        raise ListError(f"file list {path} includes itself")
    base = os.path.dirname(path)
    text = open(path).read()
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    words = []
    for line in text.splitlines():
        line = re.split(r"//|#", line, maxsplit=1)[0]
        words.extend(shlex.split(line))
    out = []
    index = 0

    def absolute(value, origin=root):
        value = os.path.expandvars(value)
        return value if os.path.isabs(value) else os.path.normpath(os.path.join(origin, value))

    while index < len(words):
        word = words[index]
        index += 1
        if word in ("-f", "-F"):
            if index >= len(words):
                raise ListError(f"{path}: {word} without a file")
            origin = root if word == "-f" else base
            out.extend(expand_filelist(absolute(words[index], origin), root, seen + [path]))
            index += 1
        elif word in ("-y", "-v", "-I"):
            if index >= len(words):
                raise ListError(f"{path}: {word} without a path")
            out.extend([word, absolute(words[index])])
            index += 1
        elif word in ("-D", "-U", "-G"):
            if index >= len(words):
                raise ListError(f"{path}: {word} without a value")
            out.extend([word, words[index]])
            index += 1
        elif word.startswith("+incdir+"):
            dirs = [absolute(d) for d in word[len("+incdir+"):].split("+") if d]
            out.append("+incdir+" + "+".join(dirs))
        elif word.startswith("-I") and len(word) > 2:
            out.append("-I" + absolute(word[2:]))
        elif word.startswith(("-", "+")):
            out.append(word)
        else:
            source = absolute(word)
            if not os.path.isfile(source):
                raise ListError(f"{os.path.relpath(path, root)}: missing file {word}")
            out.append(source)
    return out


def wait_with_usage(process, deadline):
    """Reap a child by wait4 so that its resource use is kept; (None, None) past the deadline."""
    pause = 0.005
    while True:
        pid, status, usage = os.wait4(process.pid, 0 if deadline is None else os.WNOHANG)
        if pid == process.pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage
        if time.monotonic() >= deadline:
            return None, None
        time.sleep(pause)
        pause = min(pause * 2, 0.2)


def fill(template, **values):
    return [word.format(**values) for word in shlex.split(template)]


class Runner:
    def __init__(self, args):
        self.args = args
        self.root = os.path.abspath(args.root)
        self.out = os.path.abspath(args.out)
        self.print_lock = threading.Lock()
        self.compile_locks = {}
        self.compile_results = {}
        self.table_lock = threading.Lock()
        self.runtime_lock = threading.Lock()
        # CPU seconds of the Verilator compile that each test made, inside its own figure
        self.compile_cpu = {}
        # a compile keeps within the runner's own job count
        self.jobs = max(1, min(args.jobs, (os.cpu_count() or 2) // 2))
        self.cache = os.path.join(self.out, ".sim-cache")
        # parameter sets of the heavy top that more than one selected test runs
        self.shared_builds = set()
        # the coverage run starts two runners on one folder, so each keeps its run-time objects apart
        self.runtime = os.path.join(self.out, ".verilator", f"runtime-{os.getpid()}")

    def say(self, text):
        with self.print_lock:
            print(text, flush=True)

    def execute(self, command, log, cwd, timeout, mode="a"):
        """Run a command into a log; return (exit code or None on timeout, seconds, CPU seconds).

        The CPU time is the user and system time of the child and of every
        process it waited for, so a simulator's own compile steps count.
        """
        start = time.monotonic()
        with open(log, mode) as handle:
            handle.write("$ " + " ".join(shlex.quote(w) for w in command) + "\n")
            handle.flush()
            try:
                process = subprocess.Popen(command, cwd=cwd, stdout=handle,
                                           stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                           start_new_session=True)
            except OSError as err:
                handle.write(f"cannot start: {err}\n")
                return 127, 0.0, 0.0
            code, usage = wait_with_usage(process, start + timeout)
            if code is None:
                os.killpg(process.pid, signal.SIGKILL)
                code, usage = wait_with_usage(process, None)
                handle.write(f"\nwall-clock limit of {timeout} s reached\n")
                code = None
        return code, time.monotonic() - start, usage.ru_utime + usage.ru_stime

    def verilator_binary(self, test, filelist_words, log):
        """Return (binary or None, compile log, exit code, CPU seconds of a compile made by this call)."""
        params = [f"-G{p}={v}" for p, v in test.params]
        key_text = json.dumps([test.top, filelist_words, params])
        key = hashlib.sha1(key_text.encode()).hexdigest()[:16]
        with self.table_lock:
            lock = self.compile_locks.setdefault(key, threading.Lock())
        with lock:
            if key in self.compile_results:
                return self.compile_results[key] + (0.0,)
            folder = os.path.join(self.out, ".verilator", key)
            shutil.rmtree(folder, ignore_errors=True)
            os.makedirs(folder)
            listing = os.path.join(folder, "files.f")
            with open(listing, "w") as handle:
                handle.write("\n".join(filelist_words) + "\n")
            jobs = self.jobs
            command = ["verilator", "--cc", "--main", "--exe", "--timing", "--assert", "-Wno-fatal",
                       "--x-initial", "unique", "--top-module", test.top, "-f", listing,
                       "-Mdir", folder, "-o", "Vsim", "-j", str(jobs)] + params
            command += shlex.split(self.args.verilator_args)
            compile_log = os.path.join(folder, "compile.log")
            deadline = time.monotonic() + self.args.compile_timeout
            code, _, cpu = self.execute(command, compile_log, folder, self.args.compile_timeout, "w")
            if code == 0:
                code, runtime_cpu = self.verilator_runtime(folder, f"V{test.top}", compile_log, deadline)
                cpu += runtime_cpu
            if code == 0:
                make = ["make", "-C", folder, "-f", f"V{test.top}.mk", "-j", str(jobs)]
                code, _, make_cpu = self.execute(make, compile_log, folder, max(1, deadline - time.monotonic()))
                cpu += make_cpu
            binary = os.path.join(folder, "Vsim")
            result = (binary if code == 0 and os.path.exists(binary) else None, compile_log, code)
            self.compile_results[key] = result
            return result + (cpu,)

    def verilator_runtime(self, folder, prefix, compile_log, deadline):
        """Put Verilator's run-time library objects into a verilated folder; return (exit code, CPU seconds).

        Every compile of one runner takes the same Verilator options, so its
        run-time objects are the same; each is compiled once and copied into
        the later folders, newer than their makefile, so that make keeps them.
        """
        text = open(os.path.join(folder, f"{prefix}_classes.mk")).read()
        names = []
        for block in re.findall(r"^VM_GLOBAL_(?:FAST|SLOW) \+= \\\n((?:  \S+ \\\n)*)", text, re.M):
            names += block.split()[::2]
        runtime = self.runtime
        cpu = 0.0
        with self.runtime_lock:
            missing = [n for n in names if not os.path.exists(os.path.join(runtime, n + ".o"))]
            if missing:
                make = ["make", "-C", folder, "-f", f"{prefix}.mk", "-j", str(self.jobs)] + [n + ".o" for n in missing]
                code, _, cpu = self.execute(make, compile_log, folder, max(1, deadline - time.monotonic()))
                if code != 0:
                    return code, cpu
                os.makedirs(runtime, exist_ok=True)
                for name in missing:
                    for suffix in (".o", ".d"):
                        if os.path.exists(os.path.join(folder, name + suffix)):
                            shutil.copyfile(os.path.join(folder, name + suffix), os.path.join(runtime, name + suffix))
            for name in names:
                for suffix in (".o", ".d"):
                    if not os.path.exists(os.path.join(folder, name + suffix)) \
                            and os.path.exists(os.path.join(runtime, name + suffix)):
                        shutil.copyfile(os.path.join(runtime, name + suffix), os.path.join(folder, name + suffix))
        return 0, cpu

    def build_key(self, test):
        return (test.top, tuple(test.params), tuple(test.randinit))

    def shared_listing(self, words):
        """Return a file list named by its contents, because the cache tells compiles apart by the list's path."""
        text = "\n".join(words) + "\n"
        folder = os.path.join(self.cache, "lists")
        listing = os.path.join(folder, hashlib.sha1(text.encode()).hexdigest()[:16] + ".f")
        with self.table_lock:
            if not os.path.exists(listing):
                os.makedirs(folder, exist_ok=True)
                with open(listing + ".tmp", "w") as handle:
                    handle.write(text)
                os.replace(listing + ".tmp", listing)
        return listing

    def run_one(self, test):
        """Return (status, reason, seconds, CPU seconds); a shared Verilator compile counts once."""
        folder = os.path.join(self.out, test.name)
        shutil.rmtree(folder, ignore_errors=True)
        os.makedirs(folder)
        log = os.path.join(folder, "sim.log")
        open(log, "w").close()
        timeout = test.timeout
        if self.args.timeout_cap:
            timeout = min(timeout, self.args.timeout_cap)
        try:
            words = expand_filelist(os.path.join(self.root, test.filelist), self.root)
        except ListError as err:
            with open(log, "a") as handle:
                handle.write(f"{err}\n")
            return "error", str(err), 0.0, 0.0
        listing = os.path.join(folder, "files.f")
        with open(listing, "w") as handle:
            handle.write("\n".join(words) + "\n")
        plusargs = test.plusargs + [f"+lme_root={self.root}"]

        compile_cpu = 0.0
        if self.args.sim == "verilator":
            binary, compile_log, code, compile_cpu = self.verilator_binary(test, words, log)
            with self.table_lock:
                self.compile_cpu[test.name] = compile_cpu
            if binary is None:
                with open(log, "a") as handle:
                    handle.write(open(compile_log).read())
                what = "compile timed out" if code is None else "compile failed"
                return "build-error", f"{what}, see {os.path.relpath(compile_log, self.root)}", 0.0, compile_cpu
            command = [binary, f"+verilator+seed+{test.seed}"]
            if test.randinit:
                # Verilator cannot limit the random start to one module, so the whole design starts random
                command.append("+verilator+rand+reset+2")
            command += plusargs
        else:
            cached = self.args.sim_cache and self.build_key(test) in self.shared_builds
            run_listing = self.shared_listing(words) if cached else listing
            command = fill(self.args.sim_run, files=run_listing, top=test.top, seed=test.seed)
            for param, value in test.params:
                command += fill(self.args.sim_param, name=param, value=value)
            for module in test.randinit:
                command += fill(self.args.sim_randinit, module=module, seed=test.seed)
            if cached:
                command += fill(self.args.sim_cache, folder=self.cache)
            command += plusargs

        code, seconds, cpu = self.execute(command, log, folder, timeout)
        cpu += compile_cpu
        if code is None:
            return "timeout", f"wall-clock limit of {timeout} s", seconds, cpu
        text = open(log, errors="replace").read()
        failures = [line.strip() for line in text.splitlines() if FAILURE_LINE.search(line)]
        if code == 0 and not failures and PASS_LINE.search(text):
            return "pass", "", seconds, cpu
        if self.args.sim != "verilator" and self.args.sim_elab:
            check = fill(self.args.sim_elab, files=listing, top=test.top)
            for param, value in test.params:
                check += fill(self.args.sim_param, name=param, value=value)
            elab_code, _, elab_cpu = self.execute(check, os.path.join(folder, "elab.log"), folder,
                                                  self.args.compile_timeout, "w")
            cpu += elab_cpu
            if elab_code != 0:
                return "build-error", "does not compile, see elab.log", seconds, cpu
        if failures:
            reason = failures[0]
        elif code != 0:
            reason = f"exit code {code}"
        else:
            reason = "no TEST PASSED line"
        return "fail", reason[:160], seconds, cpu


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--root", default=".", help="repository root (or a copy of it)")
    parser.add_argument("--out", default=None, help="output folder (default ROOT/build/test)")
    parser.add_argument("--tests", default="", help="test name globs, comma or space separated")
    parser.add_argument("--groups", default="", help="list names (dv/tests.d/NAME.list)")
    parser.add_argument("--list-dir", default="dv/tests.d", help="folder of the test lists, from the root")
    parser.add_argument("--sim", default=os.environ.get("LME_SIM", ""),
                        help="'verilator', or any other name for the templated simulator")
    parser.add_argument("--sim-run", default=os.environ.get("LME_SIM_RUN", ""))
    parser.add_argument("--verilator-args", default="", help="more Verilator options, such as coverage")
    parser.add_argument("--sim-elab", default=os.environ.get("LME_SIM_ELAB", ""))
    parser.add_argument("--sim-param", default=os.environ.get("LME_SIM_PARAM", ""))
    parser.add_argument("--sim-randinit", default=os.environ.get("LME_SIM_RANDINIT", ""))
    parser.add_argument("--sim-cache", default=os.environ.get("LME_SIM_CACHE", ""),
                        help="option template that lets runs of the heavy top share their compile")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--heavy-top", default="tb_lme_top",
                        help="testbench top whose runs are memory-heavy (full-size engine)")
    parser.add_argument("--heavy-jobs", type=int, default=3,
                        help="how many memory-heavy runs may go at once")
    parser.add_argument("--timeout-cap", type=int, default=0,
                        help="lower every test's wall-clock limit to this many seconds")
    parser.add_argument("--compile-timeout", type=int, default=900)
    parser.add_argument("--json", default="", help="write results to this file (default OUT/results.json)")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    args.out = args.out or os.path.join(root, "build", "test")
    if not args.sim:
        print("error: no simulator chosen (--sim or LME_SIM)")
        print("0 passed, 1 failed")
        return 2
    if args.sim != "verilator":
        missing = [n for n in ("sim_run", "sim_param", "sim_randinit") if not getattr(args, n)]
        if missing:
            print("error: simulator templates missing: " + ", ".join("--" + n.replace("_", "-") for n in missing))
            print("0 passed, 1 failed")
            return 2

    list_dir = os.path.join(root, args.list_dir)
    lists = sorted(f for f in os.listdir(list_dir) if f.endswith(".list")) if os.path.isdir(list_dir) else []
    groups = [g for g in re.split(r"[,\s]+", args.groups) if g]
    if groups:
        unknown = [g for g in groups if f"{g}.list" not in lists]
        lists = [f for f in lists if f[:-5] in groups]
    else:
        unknown = []

    tests, errors = [], []
    for group in unknown:
        errors.append(f"no list {args.list_dir}/{group}.list")
    for name in lists:
        found, bad = parse_list(os.path.join(list_dir, name), root)
        tests += found
        errors += bad
    names = {}
    for test in tests:
        if test.name in names:
            errors.append(f"{test.where}: test name {test.name} also at {names[test.name]}")
        names.setdefault(test.name, test.where)
    known, known_errors = parse_known(os.path.join(root, "dv", "known_issues.list"))
    errors += known_errors

    patterns = [p for p in re.split(r"[,\s]+", args.tests) if p]
    if patterns:
        tests = [t for t in tests if any(fnmatch.fnmatchcase(t.name, p) for p in patterns)]
    if not tests and not errors:
        errors.append("no test selected" if (patterns or groups) else f"no test lists in {args.list_dir}")

    for error in errors:
        print(f"ERROR {error}", flush=True)
    if not patterns and not groups:
        for name in sorted(set(known) - set(names)):
            print(f"note: known issue {name} names no listed test", flush=True)

    runner = Runner(args)
    os.makedirs(args.out, exist_ok=True)
    shutil.rmtree(runner.cache, ignore_errors=True)
    results = {}

    # the first run of each shared heavy parameter set goes ahead, so that the others find its compile in the cache
    if args.sim_cache:
        seen = set()
        ahead = []
        for test in tests:
            key = runner.build_key(test)
            if test.top == args.heavy_top:
                if key in seen:
                    runner.shared_builds.add(key)
                else:
                    seen.add(key)
                    ahead.append(test)
        ahead = [t for t in ahead if runner.build_key(t) in runner.shared_builds]
        tests = ahead + [t for t in tests if t not in ahead]

    heavy_slots = threading.Semaphore(max(1, args.heavy_jobs))

    def work(test):
        if test.top == args.heavy_top:
            with heavy_slots:
                status, reason, seconds, cpu = runner.run_one(test)
        else:
            status, reason, seconds, cpu = runner.run_one(test)
        compile_cpu = runner.compile_cpu.get(test.name, 0.0)
        results[test.name] = {"status": status, "reason": reason, "seconds": round(seconds, 2),
                              "cpu_seconds": round(cpu, 2), "compile_cpu_seconds": round(compile_cpu, 2),
                              "known": known.get(test.name, ""), "where": test.where}
        shared = f", {compile_cpu:.1f} s of it the compile of its build" if compile_cpu else ""
        log = os.path.relpath(os.path.join(args.out, test.name, "sim.log"), os.getcwd())
        if test.name in known:
            shown = "passes" if status == "pass" else f"{status}: {reason}"
            runner.say(f"KNOWN  {test.name}  {shown}  (known issue: {known[test.name]})")
        elif status == "pass":
            runner.say(f"PASS   {test.name}  {seconds:.1f} s, {cpu:.1f} s CPU{shared}")
        else:
            runner.say(f"{status.upper():6} {test.name}  {reason}  ({log})")

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        list(pool.map(work, tests))
    shutil.rmtree(runner.cache, ignore_errors=True)
    shutil.rmtree(runner.runtime, ignore_errors=True)

    passed = sum(1 for n, r in results.items() if r["status"] == "pass" and n not in known)
    failed = sum(1 for n, r in results.items() if r["status"] != "pass" and n not in known)
    failed += len(errors)
    known_run = sorted(n for n in results if n in known)
    if known_run:
        now_pass = [n for n in known_run if results[n]["status"] == "pass"]
        print(f"{len(known_run)} known issues run, not counted", flush=True)
        if now_pass:
            print("known issues that now pass: " + ", ".join(now_pass), flush=True)
    cpu_total = sum(r["cpu_seconds"] for r in results.values())
    costliest = sorted(results, key=lambda n: results[n]["cpu_seconds"], reverse=True)[:COSTLIEST_SHOWN]
    if costliest:
        print(f"CPU time {cpu_total / 60:.1f} min in all; costliest: "
              + ", ".join(f"{n} {results[n]['cpu_seconds']:.0f} s" for n in costliest), flush=True)
    compiles = [r["compile_cpu_seconds"] for r in results.values() if r["compile_cpu_seconds"]]
    if compiles:
        print(f"of which {len(compiles)} Verilator compiles {sum(compiles) / 60:.1f} min, "
              f"each counted in the first test of its build", flush=True)
    with open(args.json or os.path.join(args.out, "results.json"), "w") as handle:
        json.dump({"results": results, "errors": errors, "cpu_seconds": round(cpu_total, 2)}, handle, indent=1)
    print(f"{passed} passed, {failed} failed", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
