#!/usr/bin/env python3
"""Builds the simulation configurations, runs the test lists and records one result per run;
with --summary it counts the recorded results, with --coverage it keeps every run's coverage data.
"""
import argparse, itertools, os, pathlib, queue, re, shutil, subprocess, sys, threading

ROOT = pathlib.Path(__file__).resolve().parent.parent
# Positional parameters of the element benches' configuration lines; other benches name theirs.
PARAMS = ("FS_DELAY", "NIBBLE_SEL", "STRIP_ROUTE", "ROUTE_SWAP_EN")
# Configuration files: the element and fabric's, then one per companion block.
CONFIG_FILES = ("tests/cases/configs.list", "tests/cases/*.configs")
# A bench line's cxx=O0 builds without C++ optimisation, for benches whose optimised build costs
# more CPU than their runs would gain. Such a build also compiles the generated C++ as one unit:
# split into groups, each group pays again for the large precompiled header of the model
# (about a third more CPU), and the runner keeps every core busy with other builds anyway.
CXX_O0 = ["-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 VM_PARALLEL_BUILDS=0"]
# Lint and style warnings are the lint target's (Verilator -Wall there); simulation builds
# keep every other warning fatal.
SIM_FLAGS = ["--binary", "--timing", "--assert", "--x-initial", "unique", "--x-assign", "unique",
             "-Wno-lint", "-Wno-style", "-O2"]
# Every C++ compile goes through ccache, kept in the build folder: the Verilator runtime library
# (the same for every build of one flag set) and the C++ files that a patched copy or a mutant
# leaves unchanged are then compiled once. The cap keeps a long-lived build folder to a few GB.
CCACHE_MAX_SIZE = "4G"
WALL_LIMIT_S = 900  # a run past this is recorded as a failure (wall-clock time-out), never a pass
FAIL_MARKS = re.compile(r"TEST FAILED|%Error|%Fatal|Assertion failed")
# Toggle points: Verilator 5 keeps a 0->1 and a 1->0 count for every bit of every signal.
COV_FLAGS = ["--coverage-line", "--coverage-toggle", "--coverage-user"]
# Coverage builds use this loop instead of the generated one (--binary) to count every
# instance apart (the generated loop merges the generate copies of a cover statement), and to
# write the counts after the first evaluation at time zero to <data file>.t0: the toggles of
# initial values settling (random power-up contents, a reset from time zero), which the
# coverage check subtracts.
COV_MAIN = """#include "verilated.h"
#include "verilated_cov.h"
#include "V{top}.h"
int main(int argc, char** argv) {{
  const std::unique_ptr<VerilatedContext> contextp{{new VerilatedContext}};
  contextp->commandArgs(argc, argv);
  contextp->coveragep()->forcePerInstance(true);
  const std::unique_ptr<V{top}> topp{{new V{top}{{contextp.get(), ""}}}};
  bool settled = false;
  while (!contextp->gotFinish()) {{
    topp->eval();
    if (!settled) {{
      contextp->coveragep()->write(contextp->coverageFilename() + ".t0");
      settled = true;
    }}
    if (!topp->eventsPending()) break;
    contextp->time(topp->nextTimeSlot());
  }}
  topp->final();
  contextp->coveragep()->write();
  return 0;
}}
"""


def read_lines(path):
    for raw in open(path):
        line = raw.strip()
        if line and not line.startswith("#"):
            yield line


def config_files():
    files = []
    for pattern in CONFIG_FILES:
        files += sorted(ROOT.glob(pattern))
    return files


def list_files(flist):
    """The source files that a file list and the lists it nests name (include folders aside); a
    missing file is left to the build to report."""
    if not (ROOT / flist).is_file():
        return []
    files = []
    for item in read_lines(ROOT / flist):
        if item.startswith("-f "):
            files += list_files(item[3:].strip())
        elif not item.startswith(("+", "-", "//")) and (ROOT / item).is_file():
            files.append(ROOT / item)
    return files


def build_cost(bench):
    """Estimated build time, known before building, to start the longest builds first: the bytes
    of the bench's sources, doubled for a bench flagged cxx=O0 (the flag marks the benches whose
    generated C++ is largest; unoptimised, it still compiles longest)."""
    files = {f for key in ("rtl_f", "tb_f", "chk_f") for f in list_files(bench[key])}
    return sum(f.stat().st_size for f in files) * (2 if bench["cxx"] else 1)


def use_ccache(cache_dir, build_dir):
    """Sends the C++ compiles of every later build through ccache with its cache in cache_dir;
    returns the cache's counters now, or None when ccache is missing."""
    if shutil.which("ccache") is None:
        return None
    os.environ.pop("CCACHE_DISABLE", None)
    os.environ.update({
        "OBJCACHE": "ccache",  # Verilator's makefile puts it in front of every compile
        "CCACHE_DIR": str(cache_dir),  # nothing under HOME: an empty HOME works
        "CCACHE_MAXSIZE": CCACHE_MAX_SIZE,
        # Patched copies and object folders sit at different paths under the build folder:
        # hash those paths relative to the compile's folder, and not the folder itself.
        "CCACHE_BASEDIR": str(build_dir),
        "CCACHE_NOHASHDIR": "1"})
    return ccache_counts()


def ccache_counts():
    out = subprocess.run(["ccache", "--print-stats"], capture_output=True, text=True, check=True).stdout
    return {key: int(value) for key, value in (line.split("\t") for line in out.splitlines())}


def ccache_report(before, log):
    """Writes this run's hits and misses to log, and prints them: the difference of the cache's
    counters (another runner sharing the cache moves them too), then ccache's own statistics."""
    now = ccache_counts()
    hits = sum(now[k] - before.get(k, 0) for k in ("direct_cache_hit", "preprocessed_cache_hit"))
    line = f"ccache: {hits} hits, {now['cache_miss'] - before.get('cache_miss', 0)} misses in this run"
    stats = subprocess.run(["ccache", "--show-stats"], capture_output=True, text=True).stdout
    pathlib.Path(log).write_text(line + "\n" + stats)
    print(line, flush=True)


def read_benches():
    """Bench lines: bench <name> <top> <rtl file list> <bench file list> <checker file list> [cxx=O0]."""
    benches = {}
    for path in config_files():
        for line in read_lines(path):
            fields = line.split()
            if fields[0] != "bench":
                continue  # configuration and "top" lines (the Makefile's lint and elab list)
            if len(fields) not in (6, 7) or fields[1] in benches or fields[6:] not in ([], ["cxx=O0"]):
                sys.exit(f"unparsed or repeated bench line in {path.name}: {line}")
            benches[fields[1]] = {"top": fields[2], "rtl_f": fields[3], "tb_f": fields[4],
                                  "chk_f": fields[5], "cxx": CXX_O0 if fields[6:] else []}
    return benches


def read_configs():
    """Configuration lines: <name> <bench> <parameters> [patch=<file>:<old>:<new>]. Element
    benches give their four parameters by position, other benches as NAME=VALUE."""
    configs = {}
    for path in config_files():
        for line in read_lines(path):
            head, _, patch = line.partition("patch=")
            fields = head.split()
            if fields[0] in ("bench", "top"):
                continue
            if len(fields) < 2 or fields[0] in configs:
                sys.exit(f"unparsed or repeated configuration line in {path.name}: {line}")
            named = all("=" in f for f in fields[2:])
            gparams = fields[2:] if named else [f"{p}={v}" for p, v in zip(PARAMS, fields[2:])]
            configs[fields[0]] = {"bench": fields[1], "params": fields[2:], "gparams": gparams,
                                  "patch": patch.strip()}
    return configs


def build(name, cfg, build_dir, coverage=False, no_checkers=False):
    """Verilates one configuration; a patched configuration is built from a copy of the tree."""
    out = build_dir / name
    shutil.rmtree(out, ignore_errors=True)
    out.mkdir(parents=True)
    src = ROOT
    if cfg["patch"]:
        src = out / "src"
        for part in ("rtl", "tb"):
            shutil.copytree(ROOT / part, src / part)
        rel, old, new = cfg["patch"].split(":", 2)
        target = src / rel
        text = target.read_text()
        if text.count(old) != 1:
            shutil.rmtree(src, ignore_errors=True)
            return False, f"patch text found {text.count(old)} times in {rel}, not once: {old}"
        target.write_text(text.replace(old, new))
    ok = verilate(src, cfg, out / "obj", out / "sim", out / "build.log", coverage, no_checkers)
    # The C++ objects of a large bench take about thirty times the space of its simulator, and
    # many configurations are built before their runs end: only the simulator and its log stay.
    shutil.rmtree(out / "obj", ignore_errors=True)
    if src != ROOT:
        shutil.rmtree(src, ignore_errors=True)
    return ok, f"build log: {out / 'build.log'}"


def verilate(src, cfg, obj_dir, sim, log, coverage=False, no_checkers=False):
    """Builds the configuration's bench from the tree at src into the simulator sim; with
    no_checkers, without the bench's checker file list (the bound checkers and their bind file)."""
    bench = read_benches()[cfg["bench"]]
    top = bench["top"]
    cmd = ["verilator", *SIM_FLAGS, "-j", "2", "--top-module", top, "--Mdir", str(obj_dir),
           "-o", str(sim), "-f", bench["rtl_f"], *([] if no_checkers else ["-f", bench["chk_f"]]),
           "-f", bench["tb_f"]]
    cmd += [f"-G{p}" for p in cfg["gparams"]] + bench["cxx"]
    if coverage:
        main_cpp = pathlib.Path(sim).parent / "main.cpp"
        main_cpp.write_text(COV_MAIN.format(top=top))
        at = cmd.index("--binary")
        cmd[at:at + 1] = ["--cc", "--exe", "--build", *COV_FLAGS, str(main_cpp)]
    proc = subprocess.run(cmd, cwd=src, capture_output=True, text=True)
    pathlib.Path(log).write_text(proc.stdout + proc.stderr)
    return proc.returncode == 0


def run(entry, build_dir, cov_data=None):
    cfg, test, seed, extra, expect_fail = entry["cfg"], entry["test"], entry["seed"], entry["extra"], entry["expect_fail"]
    cmd = [str(build_dir / cfg / "sim"), f"+test={test}", f"+seed={seed}", *extra]
    if cov_data:
        cmd.append(f"+verilator+coverage+file+{cov_data / (entry['name'] + '.dat')}")
    try:
        proc = subprocess.run(cmd, capture_output=True, text=True, timeout=WALL_LIMIT_S)
        log, rc = proc.stdout + proc.stderr, proc.returncode
    except subprocess.TimeoutExpired as exc:
        log, rc = f"{exc.stdout or ''}\nwall-clock time-out after {WALL_LIMIT_S} s\n", -1
    passed_line = re.search(rf"^TEST PASSED {re.escape(test)}\s*$", log, re.M)
    failed_line = re.search(rf"^TEST FAILED {re.escape(test)}\b", log, re.M)
    if expect_fail:
        # The deliberate test bug must be caught by the named check of the bench, not by a
        # crash, a time-out or any other failure.
        reason = expect_fail if isinstance(expect_fail, str) else ""
        named = re.search(rf"^TEST FAILED {re.escape(test)}: {re.escape(reason)}", log, re.M)
        ok = named is not None and passed_line is None and rc != -1
    else:
        ok = rc == 0 and passed_line is not None and not FAIL_MARKS.search(log)
    if cov_data and ok and not (cov_data / (entry["name"] + ".dat")).is_file():
        ok, log = False, log + "\nno coverage data file written\n"
    return ok, log


def record(results, name, status, log, detail="", quiet=False):
    (results / f"{name}.log").write_text(log)
    (results / f"{name}.result").write_text(f"{status} {detail}".strip() + "\n")
    if not quiet:
        print(f"{status:5} {name} {detail}".rstrip(), flush=True)


def summary(results):
    counts = {"PASS": 0, "FAIL": 0, "XFAIL": 0}
    for res in sorted(results.glob("*.result")):
        status = res.read_text().split()[0]
        counts[status] = counts.get(status, 0) + 1
        if status != "PASS":
            print(f"{status:5} {res.stem}")
    if counts["XFAIL"]:
        print(f"{counts['XFAIL']} known failures (README known issues), not counted")
    total = counts["PASS"] + counts["FAIL"]
    if total == 0:
        counts["FAIL"] = 1  # nothing ran: that is a failure, never a pass
    line = f"{counts['PASS']} passed, {counts['FAIL']} failed"
    (results / "summary.txt").write_text(line + "\n")
    print(line)
    return counts["FAIL"] == 0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", type=pathlib.Path, default=ROOT / "build/sim")
    ap.add_argument("--results", type=pathlib.Path)
    ap.add_argument("--summary", action="store_true")
    ap.add_argument("--coverage", type=pathlib.Path, help="coverage builds, data and results in DIR")
    ap.add_argument("--ccache", type=pathlib.Path, help="the compiler cache (default: ccache in the build folder)")
    ap.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                    help="workers (default: the cores this process may use)")
    ap.add_argument("lists", nargs="*")
    args = ap.parse_args()
    if args.jobs < 1:
        ap.error("--jobs must be at least 1")
    cov_data = None
    if args.coverage:
        args.coverage = args.coverage.resolve()
        args.ccache = args.ccache or args.coverage / "ccache"
        args.build, args.results, cov_data = args.coverage / "sim", args.coverage / "results", args.coverage / "data"
        for stale in (args.results, cov_data):  # no data or result of an earlier run is counted
            shutil.rmtree(stale, ignore_errors=True)
        cov_data.mkdir(parents=True)
    elif args.results is None:
        ap.error("the following arguments are required: --results")
    args.build = args.build.resolve()  # Verilator resolves -o against its own output folder
    args.results.mkdir(parents=True, exist_ok=True)
    if args.summary:
        sys.exit(0 if summary(args.results) else 1)
    # Stays FAIL unless the runner gets to its end, so a crash can never leave CI green.
    record(args.results, "test.runner", "FAIL", "", "the runner did not finish", quiet=True)
    (args.results / "metrics.txt").unlink(missing_ok=True)
    cache_start = use_ccache((args.ccache or args.build / "ccache").resolve(), args.build)
    if cache_start is None:
        record(args.results, "test.runner", "FAIL", "", "ccache not found: every build compiles through it")
        sys.exit(1)
    configs = read_configs()
    entries, seen = [], set()
    ok_all = True
    for lst in args.lists:
        for number, line in enumerate(read_lines(ROOT / lst), 1):
            fields = line.split()
            flags = fields[3:]
            bad = [f for f in flags if not (f.startswith("+") or f == "xfail"
                                            or (f.startswith("expect=fail:") and len(f) > len("expect=fail:")))]
            if len(fields) < 3 or bad:
                record(args.results, f"test.list.{pathlib.Path(lst).stem}.{number}", "FAIL", line,
                       "unparsed test-list line: " + line)
                ok_all = False
                continue
            cfg, test, seed = fields[:3]
            name = f"test.{cfg}.{test}.{seed}"
            while name in seen:
                name += "+"
            seen.add(name)
            if cov_data and configs.get(cfg, {}).get("patch"):
                print(f"SKIP  {name} (deliberate test bug on a copy of the RTL: not counted for coverage)")
                continue
            entries.append({"name": name, "cfg": cfg, "test": test, "seed": seed,
                            "extra": [f for f in flags if f.startswith("+")],
                            "expect_fail": next((f.split(":", 1)[1] for f in flags if f.startswith("expect=fail:")), ""),
                            "xfail": "xfail" in flags})
    needed = sorted({e["cfg"] for e in entries})
    benches = read_benches()
    unknown = {c for c in needed if c not in configs or configs[c]["bench"] not in benches}
    for cfg in sorted(unknown):
        print(f"unknown configuration {cfg}")
    by_cfg = {c: [e for e in entries if e["cfg"] == c] for c in needed}
    runs_left = {c: len(by_cfg[c]) for c in needed}
    # One scheduler for builds and runs, one job per worker (verilation is single-threaded and
    # most companion benches' C++ is built unoptimised, so the two compile jobs of a build
    # rarely overlap). A configuration's runs go before the builds still waiting, and its
    # simulator is removed after its last run: the disk holds a few simulators at a time, not
    # every configuration's.
    work = queue.PriorityQueue()
    order = itertools.count()
    lock = threading.Condition()
    outstanding = [0]
    verdict = {"ok": ok_all}
    reported = set()
    RUN, BUILD, STOP = 0, 1, 2

    def submit(priority, item, cost=0):
        with lock:
            outstanding[0] += 1
        work.put((priority, -cost, next(order), item))

    def report(e, ok, log, detail=""):
        metrics = "\n".join(l for l in log.splitlines() if l.startswith("METRIC "))
        status = "PASS" if ok else ("XFAIL" if e["xfail"] else "FAIL")
        if ok and e["xfail"]:
            # A known failure that passes is stale: its flag and its known-issue line must go.
            ok, status, detail = False, "FAIL", "passed although marked xfail (a known failure)"
        if not detail and e["expect_fail"] and ok:
            detail = "(expected failure seen)"
        with lock:
            record(args.results, e["name"], status, log, detail)
            reported.add(e["name"])
            if metrics:
                with open(args.results / "metrics.txt", "a") as fh:
                    fh.write(metrics + "\n")
            verdict["ok"] &= status != "FAIL"

    def build_task(cfg):
        try:
            if cfg in unknown:
                ok, detail = False, "unknown configuration or bench"
            else:
                ok, detail = build(cfg, configs[cfg], args.build, cov_data is not None)
            for e in by_cfg[cfg]:
                if ok:
                    submit(RUN, e)
                else:
                    report(e, False, "", "build failed: " + detail)
        finally:
            for other in followers.get(cfg, []):  # the cache now holds this build's objects
                submit(BUILD, other, cost[other])

    def run_task(e):
        try:
            ok, log = run(e, args.build, cov_data)
        except Exception as exc:  # a runner fault fails the run, never passes it
            ok, log = False, f"runner error: {exc!r}\n"
        report(e, ok, log)
        with lock:
            runs_left[e["cfg"]] -= 1
            last = runs_left[e["cfg"]] == 0
        if last:
            (args.build / e["cfg"] / "sim").unlink(missing_ok=True)

    def worker():
        while True:
            priority, _, _, item = work.get()
            if priority == STOP:
                return
            try:
                (run_task if priority == RUN else build_task)(item)
            except Exception as exc:
                # A fault of the runner fails the run or every run of the configuration, never
                # leaves them without a result.
                for e in [item] if priority == RUN else by_cfg[item]:
                    try:
                        report(e, False, f"runner error: {exc!r}\n", "runner error")
                    except Exception:
                        pass
                with lock:
                    verdict["ok"] = False
                print(f"runner error: {exc!r}", flush=True)
            finally:
                with lock:
                    outstanding[0] -= 1
                    lock.notify_all()

    # Builds go longest first, so that no long build starts late and stretches the end of the
    # phase. A bench's other configurations wait for its first unpatched one: built beside it,
    # they would miss the compiler cache that it fills.
    cost = {c: 0 if c in unknown else build_cost(benches[configs[c]["bench"]]) for c in needed}
    by_bench = {}
    for cfg in sorted(needed, key=lambda c: (bool(configs.get(c, {}).get("patch")), c)):
        by_bench.setdefault(configs.get(cfg, {}).get("bench", cfg), []).append(cfg)
    followers = {group[0]: group[1:] for group in by_bench.values()}
    for cfg in followers:
        submit(BUILD, cfg, cost[cfg])
    threads = [threading.Thread(target=worker, daemon=True) for _ in range(args.jobs)]
    for th in threads:
        th.start()
    with lock:
        lock.wait_for(lambda: outstanding[0] == 0)
    for _ in threads:
        work.put((STOP, 0, next(order), None))
    for th in threads:
        th.join()
    ok_all = verdict["ok"]
    # Every run must have left its result; one without is a failure of the runner.
    missing = [e["name"] for e in entries if e["name"] not in reported]
    for name in missing:
        record(args.results, name, "FAIL", "", "no result recorded (runner fault)")
    ccache_report(cache_start, args.results / "ccache.log")
    if missing:
        sys.exit(1)
    record(args.results, "test.runner", "PASS", "")
    sys.exit(0 if ok_all else 1)


if __name__ == "__main__":
    main()
