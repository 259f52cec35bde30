#!/usr/bin/env python3
"""Line, branch and toggle coverage of the released RTL (the rtl/*.v files of the element and
fabric file lists) and the test plan's cover points, from the Verilator data files that
run_tests.py --coverage DIR wrote (DIR/data) and the benches' cover counts
(DIR/results/metrics.txt). Branch arms are every Verilator point other than a plain block.
Verilator keeps two toggle points per signal bit and instance, its 0->1 and its 1->0
transitions; those of the first evaluation at time zero (initial values settling, in each run's
.t0 snapshot) are subtracted, and a bit counts as toggled both ways when one instance of its
module, over all runs, was seen both rising and falling. Fails below 90% of lines, branches or
toggle bits, on any cover point never hit, and whenever data is missing. The report is also
written to DIR/results/coverage_report.txt, every toggle bit to DIR/results/toggle_bits.txt.
"""
import collections, glob, pathlib, re, sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TARGET = 90.0
WAIVERS = ROOT / "tests/cases/coverage_waivers.txt"
# The released element and fabric: the files of these lists (and the lists they include).
RELEASED_FILE_LISTS = ("rtl/element.f", "rtl/fabric.f")
# The bound checkers of the element and fabric benches, whose cover statements must all be hit.
CHECKER_FILE_LISTS = ("rtl/checkers/checkers.f",)
TOGGLE_DIRECTIONS = ("0->1", "1->0")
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


def listed_files(lists, suffix):
    """Files ending in suffix named by the file lists, nested -f lists followed."""
    files, pending, seen = [], list(lists), set()
    while pending:
        flist = pending.pop(0)
        if flist in seen:
            continue
        seen.add(flist)
        for word in (ROOT / flist).read_text().split():
            if word == "-f":
                continue
            if word.endswith(".f"):
                pending.append(word)
            elif word.endswith(suffix) and word not in files:
                files.append(word)
    return files


def toggle_waiver(where):
    """toggle=/regex/ exclusions match signal bits such as g_line.fsd_line_q[3]; else None."""
    if where.startswith("toggle=/") and where.endswith("/") and len(where) > len("toggle=/"):
        return re.compile(where[len("toggle=/"):-1])
    return None


def read_points(name, errors):
    """Keys and count of every point of one Verilator coverage data file."""
    text = open(name, encoding="latin-1").read().splitlines()
    if not text or text[0] != "# SystemC::Coverage-3":
        errors.append(f"{name}: not a Verilator coverage data file")
    for raw in text[1:]:
        match = POINT.fullmatch(raw)
        if not match:
            errors.append(f"{name}: unparsed line: {raw[:80]!r}")
            continue
        yield dict(kv.split("\x02", 1) for kv in match.group(1).split("\x01")[1:]), int(match.group(2))


def main(cov_dir):
    errors = []
    report = []

    def out(text=""):
        print(text)
        report.append(text)

    rtl = listed_files(RELEASED_FILE_LISTS, ".v")
    checker_files = listed_files(CHECKER_FILE_LISTS, ".sv")
    if not rtl:
        sys.exit("FAIL no RTL files in " + ", ".join(RELEASED_FILE_LISTS))
    # toggles[file, signal bit, instance][direction]: transitions summed over all runs
    toggles = collections.defaultdict(collections.Counter)
    files = sorted(glob.glob(str(cov_dir / "data/*.dat")))
    if not files:
        sys.exit(f"FAIL no coverage data files in {cov_dir / 'data'}")
    arms, line_hits, user = collections.Counter(), {}, collections.Counter()
    for name in files:
        # Toggles of the first evaluation at time zero are initial values settling, not
        # operation: the run's snapshot of them is subtracted.
        settle = collections.Counter()
        if not pathlib.Path(name + ".t0").is_file():
            errors.append(f"{name}: no time-zero snapshot {name}.t0")
        else:
            for keys, count in read_points(name + ".t0", errors):
                if keys["t"] == "toggle":
                    settle[keys["f"], keys["o"], keys["h"]] += count
        for keys, count in read_points(name, errors):
            if keys["f"] in rtl and keys["t"] == "toggle":
                bit, _, direction = keys["o"].rpartition(":")
                if direction not in TOGGLE_DIRECTIONS or not bit:
                    errors.append(f"{name}: toggle point without a direction: {keys['o']!r}")
                    continue
                toggles[keys["f"], bit, keys["h"]][direction] += count - settle[keys["f"], keys["o"], keys["h"]]
            elif keys["f"] in rtl and keys["t"] in ("line", "branch"):
                for line in lines_of(keys.get("S")):
                    line_hits[keys["f"], line] = line_hits.get((keys["f"], line), 0) + count
                if keys["o"] != "block":
                    arms[keys["f"], int(keys["l"]), int(keys["n"]), keys["o"], keys.get("S", "")] += count
            elif keys["t"] == "user" and keys["f"] in checker_files:
                hier = keys["h"].replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")
                if "*" in hier:
                    errors.append(f"{name}: merged hierarchy {hier}: build without per-instance counts")
                user[keys["f"], keys["o"], hier] += count

    # Per bit (file, signal bit): toggled both ways if one instance rose and fell.
    bits = {}
    for (path, bit, _), seen in toggles.items():
        both = all(seen[d] > 0 for d in TOGGLE_DIRECTIONS)
        bits[path, bit] = bits.get((path, bit), False) or both

    # Exclusions: file, line or /regex/ or toggle=/regex/, reason; each must match unreached
    # points only.
    waived, waived_bits = set(), set()
    for text in WAIVERS.read_text().splitlines():
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) < 3:
            errors.append(f"exclusion without a reason: {text}")
            continue
        path, where, _ = fields
        bit_pattern = toggle_waiver(where)
        if bit_pattern is not None:
            hit = {k for k in bits if k[0] == path and bit_pattern.fullmatch(k[1])}
            if not hit:
                errors.append(f"exclusion matches no toggle point: {text}")
            elif any(bits[k] for k in hit):
                errors.append(f"exclusion covers a bit toggled both ways, remove it: {text}")
            waived_bits.update(hit)
            continue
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

    # Line, branch and toggle figures per file and in total; toggle bits are counted over the
    # module's signals (all instances together), the instance column over every instance apart.
    def figure(hit, all_):
        return f"{hit:5}/{all_:<5} {100 * hit / all_:5.1f}%" if all_ else f"{'--':>18}"

    out(f"{'file':24} {'lines':>18} {'branch arms':>18} {'toggle bits':>18} {'instance bits':>18}")
    total = collections.Counter()
    for path in rtl:
        lines = [v for (f, n), v in line_hits.items() if f == path and (f, n) not in waived]
        barms = [v for k, v in arms.items() if k[0] == path and (k[0], k[1]) not in waived]
        tbits = [v for k, v in bits.items() if k[0] == path and k not in waived_bits]
        if not lines and not barms and "always" in (ROOT / path).read_text():
            errors.append(f"{path}: procedural code but no line coverage points")
        if not tbits:
            errors.append(f"{path}: no toggle coverage points")
        inst = [all(v[d] > 0 for d in TOGGLE_DIRECTIONS) for (f, bit, _), v in toggles.items()
                if f == path and (f, bit) not in waived_bits]
        row = (sum(map(bool, lines)), len(lines), sum(map(bool, barms)), len(barms),
               sum(tbits), len(tbits), sum(inst), len(inst))
        total.update(dict(zip("abcdefgh", row)))
        out(f"{path:24} {figure(*row[0:2])} {figure(*row[2:4])} {figure(*row[4:6])} {figure(*row[6:8])}")
        for (f, n), v in sorted(line_hits.items()):
            if f == path and not v and (f, n) not in waived:
                out(f"    missed line {n}: {(ROOT / f).read_text().splitlines()[n - 1].strip()}")
        for k, v in sorted(arms.items()):
            if k[0] == path and not v and (k[0], k[1]) not in waived:
                out(f"    missed branch arm '{k[3]}' at line {k[1]} column {k[2]}")
        for (f, bit), both in sorted(bits.items()):
            if f == path and not both and (f, bit) not in waived_bits:
                rise = max(v["0->1"] for (f2, b2, _), v in toggles.items() if (f2, b2) == (f, bit))
                fall = max(v["1->0"] for (f2, b2, _), v in toggles.items() if (f2, b2) == (f, bit))
                out(f"    missed toggle {bit}: not both ways in any instance"
                    f" (most rises {rise}, most falls {fall})")
    for kind, hit, all_ in (("line", "a", "b"), ("branch", "c", "d"), ("toggle", "e", "f")):
        pct = 100 * total[hit] / total[all_] if total[all_] else 0.0
        out(f"total {kind} coverage {total[hit]}/{total[all_]} = {pct:.1f}% (target {TARGET:.0f}%)")
        if not total[all_] or pct < TARGET:
            errors.append(f"{kind} coverage {pct:.1f}% below {TARGET:.0f}%")
    out(f"toggle bits of every instance apart (information): {total['g']}/{total['h']}"
        f" = {100 * total['g'] / max(total['h'], 1):.1f}%")
    out(f"exclusions applied: {len(waived)} source lines, {len(waived_bits)} toggle bits")
    (cov_dir / "results").mkdir(parents=True, exist_ok=True)
    with open(cov_dir / "results/toggle_bits.txt", "w") as fh:
        fh.write("# file signal-bit instance 0->1 1->0 (transitions summed over all runs)\n")
        for (path, bit, hier), seen in sorted(toggles.items()):
            fh.write(f"{path} {bit} {hier} {seen['0->1']} {seen['1->0']}\n")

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
    labels = {m for p in checker_files
              for m in re.findall(r"\b(c_\w+)\s*:\s*cover\s+property", (ROOT / p).read_text())}
    seen = {key.rsplit(".", 1)[-1] for key in points}
    errors += [f"cover property {lab} has no coverage data" for lab in sorted(labels - seen)]
    missed = sorted(k for k, v in points.items() if not v)
    out(f"checker cover points hit: {len(points) - len(missed)}/{len(points)}"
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
    out(f"bench cover points hit: {len(counts) - len(zero)}/{len(counts)}"
          f" (of them the test plan's: {sum(1 for m in PLAN_METRICS if counts[m])}/{len(PLAN_METRICS)})")
    errors += [f"bench cover point never hit: {m}" for m in zero]

    for err in errors:
        out(f"FAIL {err}")
    out("coverage check " + ("FAILED" if errors else "PASSED"))
    (cov_dir / "results/coverage_report.txt").write_text("\n".join(report) + "\n")
    return not errors


if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit("usage: coverage_check.py DIR")
    sys.exit(0 if main(pathlib.Path(sys.argv[1]).resolve()) else 1)
