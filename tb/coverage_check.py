#!/usr/bin/env python3
"""Line and branch coverage of rtl/*.v and the test plan's cover points, from the Verilator data
files that run_tests.py --coverage DIR wrote (DIR/data) and the benches' cover counts
(DIR/results/metrics.txt). Branch arms are every Verilator point other than a plain block.
Fails below 90% lines or branches, on any cover point never hit, and whenever data is missing.
"""
import collections, glob, pathlib, re, sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TARGET = 90.0
WAIVERS = ROOT / "tests/cases/coverage_waivers.txt"
RTL_FILE = re.compile(r"rtl/[^/]+\.v")
POINT = re.compile(r"C '((?:\x01[^\x01\x02]+\x02[^\x01]*)+)' (\d+)")
# The specification's cover points that the benches count (section "Verification plan").
PLAN_METRICS = ([f"cover_out{o}_won_by_in{i}" for o in range(4) for i in range(4)] +
                ["cover_high_beats_low", "cover_cut_ta1", "cover_cut_ta2", "cover_fs_held",
                 "cover_late_active", "cover_frame_1_after_ta", "cover_reset_in_frame"] +
                [f"cover_swap_route{r}" for r in range(4)])


def lines_of(spec):
    """Source lines of a Verilator point ("12-14,17"); empty for an arm with no statement."""
    out = set()
    for part in filter(None, (spec or "").split(",")):
        low, _, high = part.partition("-")
        out.update(range(int(low), int(high or low) + 1))
    return out


def main(cov_dir):
    errors = []
    files = sorted(glob.glob(str(cov_dir / "data/*.dat")))
    if not files:
        sys.exit(f"FAIL no coverage data files in {cov_dir / 'data'}")
    arms, line_hits, user = collections.Counter(), {}, collections.Counter()
    for name in files:
        text = open(name, encoding="latin-1").read().splitlines()
        if not text or text[0] != "# SystemC::Coverage-3":
            errors.append(f"{name}: not a Verilator coverage data file")
        for raw in text[1:]:
            match = POINT.fullmatch(raw)
            if not match:
                errors.append(f"{name}: unparsed line: {raw[:80]!r}")
                continue
            keys = dict(kv.split("\x02", 1) for kv in match.group(1).split("\x01")[1:])
            count = int(match.group(2))
            if RTL_FILE.fullmatch(keys["f"]) and keys["t"] in ("line", "branch"):
                for line in lines_of(keys.get("S")):
                    line_hits[keys["f"], line] = line_hits.get((keys["f"], line), 0) + count
                if keys["o"] != "block":
                    arms[keys["f"], int(keys["l"]), int(keys["n"]), keys["o"], keys.get("S", "")] += count
            elif keys["t"] == "user" and keys["f"].startswith("rtl/checkers/"):
                hier = keys["h"].replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")
                if "*" in hier:
                    errors.append(f"{name}: merged hierarchy {hier}: build without per-instance counts")
                user[keys["f"], keys["o"], hier] += count

    # Exclusions: file, line or /regex/, reason; each must match unreached points only.
    waived = set()
    for text in WAIVERS.read_text().splitlines():
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) < 3:
            errors.append(f"exclusion without a reason: {text}")
            continue
        path, where, _ = fields
        src = (ROOT / path).read_text().splitlines() if (ROOT / path).is_file() else []
        if where.startswith("/") and where.endswith("/") and len(where) > 1:
            hit = {n for n, t in enumerate(src, 1) if re.search(where[1:-1], t)}
        elif where.isdigit():
            hit = {int(where)}
        else:
            hit = set()
        points = [k for k in line_hits if k[0] == path and k[1] in hit] + \
                 [k for k in arms if k[0] == path and k[1] in hit]
        if not points:
            errors.append(f"exclusion matches no coverage point: {text}")
        elif any((line_hits if len(k) == 2 else arms)[k] for k in points):
            errors.append(f"exclusion covers a reached point, remove it: {text}")
        waived.update((path, k[1]) for k in points)

    # Line and branch figures per file and in total.
    print(f"{'file':28} {'lines':>15} {'branch arms':>15}")
    total = collections.Counter()
    rtl = sorted(p.relative_to(ROOT).as_posix() for p in ROOT.glob("rtl/*.v"))
    for path in rtl:
        lines = [v for (f, n), v in line_hits.items() if f == path and (f, n) not in waived]
        barms = [v for k, v in arms.items() if k[0] == path and (k[0], k[1]) not in waived]
        if not lines and not barms:
            if "always" in (ROOT / path).read_text():
                errors.append(f"{path}: procedural code but no coverage points")
            print(f"{path:28} {'no points (continuous assignments and instances only)':>31}")
            continue
        row = (sum(map(bool, lines)), len(lines), sum(map(bool, barms)), len(barms))
        total.update(dict(zip("abcd", row)))
        print(f"{path:28} {row[0]:5}/{row[1]:<4} {100 * row[0] / max(row[1], 1):5.1f}%"
              f" {row[2]:5}/{row[3]:<4} {100 * row[2] / max(row[3], 1):5.1f}%")
        for (f, n), v in sorted(line_hits.items()):
            if f == path and not v and (f, n) not in waived:
                print(f"    missed line {n}: {(ROOT / f).read_text().splitlines()[n - 1].strip()}")
        for k, v in sorted(arms.items()):
            if k[0] == path and not v and (k[0], k[1]) not in waived:
                print(f"    missed branch arm '{k[3]}' at line {k[1]} column {k[2]}")
    for kind, hit, all_ in (("line", "a", "b"), ("branch", "c", "d")):
        pct = 100 * total[hit] / total[all_] if total[all_] else 0.0
        print(f"total {kind} coverage {total[hit]}/{total[all_]} = {pct:.1f}% (target {TARGET:.0f}%)")
        if not total[all_] or pct < TARGET:
            errors.append(f"{kind} coverage {pct:.1f}% below {TARGET:.0f}%")
    print(f"exclusions applied: {len(waived)} source lines")

    # Cover properties of the bound checkers: every statement (each generate copy) at least
    # once, counted over all element instances of all runs.
    elements = {h.rsplit(".u_el_chk.", 1)[0] + "." for (_, _, h) in user if ".u_el_chk." in h}
    points = collections.Counter()
    for (path, label, hier), count in user.items():
        prefix = max((e for e in elements if hier.startswith(e)), key=len, default=None)
        if prefix is None:
            errors.append(f"cover point outside any element: {hier}")
            continue
        points[f"{path}: {hier[len(prefix):]}"] += count
    labels = {m for p in ROOT.glob("rtl/checkers/*.sv")
              for m in re.findall(r"\b(c_\w+)\s*:\s*cover\s+property", p.read_text())}
    seen = {key.rsplit(".", 1)[-1] for key in points}
    errors += [f"cover property {lab} has no coverage data" for lab in sorted(labels - seen)]
    missed = sorted(k for k, v in points.items() if not v)
    print(f"checker cover points hit: {len(points) - len(missed)}/{len(points)}"
          f" ({len(labels)} cover statements)")
    if not labels or not points:
        errors.append("no cover points found")
    errors += [f"cover point never hit: {k}" for k in missed]

    # Cover points that the benches count, summed over all runs.
    counts = collections.Counter()
    metrics = cov_dir / "results/metrics.txt"
    for raw in metrics.read_text().splitlines() if metrics.is_file() else []:
        fields = raw.split()
        if len(fields) != 4 or fields[0] != "METRIC" or not re.fullmatch(r"-?\d+(\.\d+)?", fields[3]):
            errors.append(f"unparsed metric line: {raw}")
        elif fields[2].startswith("cover_"):
            counts[fields[2]] += float(fields[3])
    errors += [f"test plan cover point {m} not reported by any run" for m in PLAN_METRICS if m not in counts]
    zero = sorted(m for m, v in counts.items() if not v)
    print(f"bench cover points hit: {len(counts) - len(zero)}/{len(counts)}"
          f" (of them the test plan's: {sum(1 for m in PLAN_METRICS if counts[m])}/{len(PLAN_METRICS)})")
    errors += [f"bench cover point never hit: {m}" for m in zero]

    for err in errors:
        print(f"FAIL {err}")
    print("coverage check " + ("FAILED" if errors else "PASSED"))
    return not errors


if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit("usage: coverage_check.py DIR")
    sys.exit(0 if main(pathlib.Path(sys.argv[1]).resolve()) else 1)
