#!/usr/bin/env python3
"""Applies each one-line fault of tests/cases/mutants.tsv (deliberate test bugs) to a copy of the
tree and runs the row's test on the copy twice, built with the bound checkers and without them,
or re-runs eqy once for a fault marked equivalent.
"""
import argparse, concurrent.futures as cf, os, pathlib, re, shutil, subprocess, sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import run_tests as rt  # noqa: E402

ROOT = rt.ROOT
TABLE = ROOT / "tests/cases/mutants.tsv"
MAX_WAIVED = 2
ROWS, CONTROL_ROWS = 30, 15
STATUS = re.compile(r"^(killed|equivalent|waived: \S.*)$")
EQY_LIMIT_S = 900
# Only the bench's own checks count as a kill: its failure line (model scoreboard, cycle
# watchdog, test checks) or a bound checker or bench assertion. A crash or time-out does not.
ASSERT_MARK = re.compile(r"Assertion failed")
# The two status columns: the bench built with the bound checkers, and without their file list
# (model scoreboard, end-to-end checker and the bench's own checks alone).
MODES = ("checkers", "no_checkers")


def read_table():
    rows = []
    for line in rt.read_lines(TABLE):
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        if (len(fields) != 10 or not all(STATUS.match(f) for f in fields[8:])
                or fields[3] not in ("control", "data") or (fields[8] == "equivalent") != (fields[9] == "equivalent")):
            sys.exit(f"unparsed table line: {line}")
        keys = ("id", "file", "line", "cls", "old", "new", "cfg", "test", *MODES)
        rows.append(dict(zip(keys, fields)))
    return rows


def listed_runs():
    """Runs of the test lists that must pass on the real RTL (expected failures excluded)."""
    runs = set()
    for lst in ("tests/cases/element.list", "tests/cases/fabric.list"):
        for line in rt.read_lines(ROOT / lst):
            flags = line.split()[3:]
            if not any(f.startswith("expect=fail") or f == "xfail" for f in flags):
                runs.add(" ".join(line.split()))
    return runs


def entry(row, build_dir):
    test, seed, *extra = row["test"].split()
    return {"cfg": row["cfg"], "test": test, "seed": seed, "extra": extra, "expect_fail": False}, build_dir


def mutate(row, out):
    """Copies rtl/ and tb/ to out/src and replaces the old text on the row's line only."""
    src = out / "src"
    shutil.rmtree(out, ignore_errors=True)
    for part in ("rtl", "tb"):
        shutil.copytree(ROOT / part, src / part)
    target = src / row["file"]
    lines = target.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].count(row["old"]) != 1:
        return None, f"old text not found once on {row['file']}:{row['line']}"
    lines[index] = lines[index].replace(row["old"], row["new"])
    target.write_text("\n".join(lines))
    return src, ""


def build_copy(src, cfg_name, cfg, out, mode):
    (out / cfg_name).mkdir(parents=True, exist_ok=True)
    ok = rt.verilate(src, cfg, out / "obj", out / cfg_name / "sim", out / "build.log",
                     no_checkers=mode == "no_checkers")
    shutil.rmtree(out / "obj", ignore_errors=True)  # the simulator binary lives outside it
    return ok


def expand(flist, tree):
    """A file list as absolute paths under tree, so that each side of eqy reads its own tree."""
    args = []
    for item in rt.read_lines(tree / flist):
        if item.startswith("+incdir+"):
            args.append(f"-I {tree / item[len('+incdir+'):]}")
        elif item.startswith("-f "):
            args += expand(item[3:].strip(), tree)
        else:
            args.append(str(tree / item))
    return args


def eqy_proof(row, src, cfg, out, jobs):
    """Gold: the unmodified top at the row's parameters; gate: the same top from the copy. Nets
    without a load are purged on both sides, so only what reaches a pin or a flop is compared.
    Only the k-induction strategy is used: eqy's sat strategy, which lets an undefined gold value
    match anything, passed a non-equivalent copy in a negative control."""
    top = row["test"].split()[1]
    flist = "rtl/fabric.f" if cfg["bench"] == "fabric" else "rtl/element.f"
    params = " ".join(f"-G {p}" for p in cfg["gparams"])
    side = lambda tree: (f"read_slang {' '.join(expand(flist, tree))} --top {top} {params}\n"
                         f"prep -flatten -top {top}\nopt_clean -purge\n")
    (out / "mutant.eqy").write_text(
        f"[gold]\n{side(ROOT)}\n[gate]\n{side(src)}\n"
        "[strategy sby]\nuse sby\ndepth 10\nengine smtbmc yices\n")
    try:
        # eqy runs its partitions through make: without -j, one after another (several
        # hundred partitions of about a second each, the longest job of the phase otherwise).
        proc = subprocess.run(["eqy", "-f", "-j", str(jobs), "-d", str(out / "eqy"), str(out / "mutant.eqy")],
                              cwd=out, capture_output=True, text=True, timeout=EQY_LIMIT_S,
                              env={**os.environ, "TMPDIR": "/tmp"})
        log = proc.stdout + proc.stderr
    except subprocess.TimeoutExpired:
        return "error", "eqy time-out"
    (out / "eqy.log").write_text(log)
    if proc.returncode == 0 and "Successfully proved designs equivalent" in log:
        return "equivalent", "eqy proved the copy equivalent to the real top"
    if "Failed to prove equivalence" in log:
        return "survived", f"eqy found no proof: {out / 'eqy.log'}"
    return "error", f"eqy did not decide: {out / 'eqy.log'}"


def first_failure(log, test):
    """The first kill line of the log, the bench's failure line or an assertion, in log order:
    it names the check that saw the fault first."""
    failed = re.compile(rf"^TEST FAILED {re.escape(test)}\b")
    for line in log.splitlines():
        if failed.match(line) or ASSERT_MARK.search(line):
            return re.sub(r"^\[\S*\]\s*", "", line.strip())[:160]
    return None


def prepare(row, build_dir, configs):
    """The mutated copy shared by both columns, or the reason it cannot be made."""
    src, why = mutate(row, build_dir / row["id"])
    if src is not None and row["cfg"] not in configs:
        src, why = None, f"unknown configuration {row['cfg']}"
    return src, why


def prove(row, src, why, build_dir, configs, jobs):
    """An equivalent row's eqy proof compares RTL only (the checkers are simulation-only), so
    one proof per run stands for both columns."""
    if src is None:
        return "error", why
    if not row["test"].startswith("eqy "):
        return "error", "an equivalent row names its eqy top as 'eqy <top>'"
    return eqy_proof(row, src, configs[row["cfg"]], build_dir / row["id"], jobs)


def judge(row, mode, src, why, build_dir, configs, baseline):
    if src is None:
        return "error", why
    out = build_dir / row["id"] / mode
    cfg = configs[row["cfg"]]
    if not baseline.get((mode, row["cfg"] + " " + row["test"]), False):
        return "error", "the row's test does not pass on the real RTL"
    if not build_copy(src, row["cfg"], cfg, out, mode):
        return "error", f"build failed (not a kill): {out / 'build.log'}"
    _, log = rt.run(*entry(row, out))
    (out / "run.log").write_text(log)
    (out / row["cfg"] / "sim").unlink(missing_ok=True)  # judged: only the logs are kept
    test = row["test"].split()[0]
    if "wall-clock time-out" in log:
        return "error", "wall-clock time-out (not a kill)"
    killer = first_failure(log, test)
    if killer:
        return "killed", killer
    if re.search(rf"^TEST PASSED {re.escape(test)}\s*$", log, re.M):
        return ("waived", row[mode]) if row[mode].startswith("waived") else ("survived", "test passed")
    return "error", f"no verdict from the bench (crash?): {out / 'run.log'}"


def run_baseline(rows, build_dir, configs, runs, pool):
    """Each named test must pass on the unmodified tree in both builds, or its kills mean nothing."""
    wanted = sorted({r["cfg"] + " " + r["test"] for r in rows if r["checkers"] != "equivalent"})
    for w in wanted:
        if w not in runs:
            print(f"not a run of the test lists: {w}")
    cfgs = [(m, c) for m in MODES for c in sorted({w.split()[0] for w in wanted})]
    build = lambda mc: mc[1] in configs and rt.build(mc[1], configs[mc[1]], build_dir / "baseline" / mc[0],
                                                       no_checkers=mc[0] == "no_checkers")[0]
    built = dict(zip(cfgs, pool.map(build, cfgs)))
    todo = [(m, w) for m in MODES for w in wanted if built[(m, w.split()[0])] and w in runs]
    results = pool.map(lambda mw: rt.run(*entry({"cfg": mw[1].split()[0], "test": " ".join(mw[1].split()[1:])},
                                                build_dir / "baseline" / mw[0])), todo)
    ok = {}
    for (m, w), (passed, _) in zip(todo, results):
        ok[(m, w)] = passed
        if not passed:
            print(f"baseline run fails on the real RTL ({m}): {w}")
    return ok


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", type=pathlib.Path, default=ROOT / "build/mutants")
    ap.add_argument("--ccache", type=pathlib.Path, help="the compiler cache (default: ccache in the build folder)")
    # One worker per core: a worker keeps one to one and a half cores busy (verilation and runs
    # are single-threaded, a build runs two compile jobs), and a fabric build's compiler, which
    # peaks near 2.2 GB, still fits eight times in memory.
    ap.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                    help="workers (default: the cores this process may use)")
    ap.add_argument("ids", nargs="*")
    args = ap.parse_args()
    if args.jobs < 1:
        ap.error("--jobs must be at least 1")
    build_dir = args.build.resolve()
    table = read_table()
    if not args.ids and (len(table) != ROWS or sum(r["cls"] == "control" for r in table) != CONTROL_ROWS):
        sys.exit(f"the table must hold {ROWS} rows, {CONTROL_ROWS} of them in control logic")
    rows = [r for r in table if not args.ids or r["id"] in args.ids]
    if not rows:
        sys.exit("no mutant rows")
    configs = rt.read_configs()
    cache_start = rt.use_ccache((args.ccache or build_dir / "ccache").resolve(), build_dir)
    if cache_start is None:
        sys.exit("ccache not found: every build compiles through it")
    copies = {r["id"]: prepare(r, build_dir, configs) for r in rows}
    with cf.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Longest first: the eqy proofs start at once, the fabric builds before the element ones.
        proofs = {r["id"]: pool.submit(prove, r, *copies[r["id"]], build_dir, configs, args.jobs)
                  for r in rows if r["checkers"] == "equivalent"}
        baseline = run_baseline(rows, build_dir, configs, listed_runs(), pool)
        sims = sorted(((r, m) for r in rows if r["id"] not in proofs for m in MODES),
                      key=lambda rm: configs.get(rm[0]["cfg"], {}).get("bench") != "fabric")
        done = dict(zip(((r["id"], m) for r, m in sims), pool.map(
            lambda rm: judge(rm[0], rm[1], *copies[rm[0]["id"]], build_dir, configs, baseline), sims)))
        for key, proof in proofs.items():
            done.update({(key, m): proof.result() for m in MODES})
    rt.ccache_report(cache_start, build_dir / "ccache.log")
    ok = True
    for mode in MODES:
        counts = dict.fromkeys(("killed", "equivalent", "waived", "survived", "error"), 0)
        print(f"-- {mode}: " + ("with the bound checkers" if mode == "checkers" else
                                "bound checkers compiled out (model scoreboard, end-to-end checker, bench checks)"))
        for row in rows:
            verdict, detail = done[(row["id"], mode)]
            counts[verdict] += 1
            print(f"{row['id']:4} {verdict:10} {row['cls']:7} {row['file']}:{row['line']:<4} "
                  f"{row['cfg']:8} {row['test']:22} {detail}")
        print(f"{mode}: {len(rows)} mutants: {counts['killed']} killed, {counts['equivalent']} proved equivalent, "
              f"{counts['waived']} waived, {counts['survived']} survived, {counts['error']} errors")
        ok &= counts["survived"] == 0 and counts["error"] == 0 and counts["waived"] <= MAX_WAIVED
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
