#!/usr/bin/env python3
# Mutation tests of the unit testbenches
#
#   draw   append rows to dv/mutants/table.tsv: lines shuffled by shuf from a
#          seeded stream, half control and half data, shared among the units
#   run    plant each row of the CI units in its own copy under build/mutants/
#          and run its unit test; a kill is a failing test of a built mutant
#   report list the verdicts of a run, which may have run the rows one by one
#   list   print the CI rows in the order CI starts them
#   prove  check with eqy that a listed survivor equals the product
#
# A time-out, a build error, a missing line or a failed proof fails the step.

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
MUT = ROOT / "dv/mutants"
TABLE = MUT / "table.tsv"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]
MAX_WAIVED = 2
PASSING = ("KILLED", "EQUIVALENT", "WAIVED")

# Fault operators in fixed order: name, pattern, replacement
OPERATORS = [
    ("eq->ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne->eq", r"!=(?!=)", "=="),
    ("and->or", r"&&", "||"),
    ("or->and", r"\|\|", "&&"),
    ("lt->le", r"(?<![<])<(?![<=])", "<="),
    ("gt->ge", r"(?<![-=>|])>(?![>=])", ">="),
    ("ge->gt", r"(?<![>])>=", ">"),
    ("plus1->plus2", r"(?<=\s)\+ 1(?![\d'])", "+ 2"),
    ("minus1->plus1", r"(?<=\s)- 1(?![\d])", "+ 1"),
    ("plus->minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus->plus", r"(?<=\s)-(?=\s)", "+"),
    ("one->zero", r"(?<![\w'])1'b1(?![\w])", "1'b0"),
    ("zero->one", r"(?<![\w'])1'b0(?![\w])", "1'b1"),
    ("not-removed", r"!(?!=)", ""),
    ("inv-removed", r"~(?![&|^])", ""),
    ("bitor->bitand", r"(?<![|])\|(?![|=-])", "&"),
    ("bitand->bitor", r"(?<![&])&(?![&=])", "|"),
    ("fill0->fill1", r"(?<![\w'])'0(?!\w)", "'1"),
]
SKIP = re.compile(r"^(module|import|parameter|localparam|input|output|logic|typedef|function|task|"
                  r"always\w*|initial|for|genvar|end\w*|begin|else\s+begin|case|unique|`|//|\)|\.)")
CONTROL = re.compile(r"^(if|else\s+if)\b|\?|==|!=|&&|\|\||(valid|ready|state|full|empty|stall|busy|"
                     r"grant|stop|hit|enable)\w*\s*(<=|=)")


def log(msg):
    print(msg, flush=True)


def norm(text):
    return " ".join(text.split())


def read_table():
    rows = []
    for raw in TABLE.read_text().splitlines():
        fields = raw.split("\t")
        if raw and not raw.startswith("#") and fields[0] != "id":
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def reasons(name):
    path = MUT / name
    found = {}
    for raw in path.read_text().splitlines() if path.exists() else []:
        parts = raw.split("#", 1)[0].split(None, 1)
        if parts:
            found[parts[0]] = parts[1] if len(parts) > 1 else ""
    return found


def unit_files(unit):
    listed = (ROOT / f"dv/unit/{unit}/files.f").read_text().split()
    return [p for p in listed if re.match(rf"rtl/mw_{unit}(_\w+)?\.sv$", p)]


def candidates(unit, taken):
    """Statement lines outside port lists, reset branches and assertions with a fault to apply."""
    rows = []
    for path in unit_files(unit):
        lines = (ROOT / path).read_text().splitlines()
        counts = {}
        for line in lines:
            counts[norm(line)] = counts.get(norm(line), 0) + 1
        skip_to = None
        depth = 0
        for number, line in enumerate(lines, 1):
            code = norm(line.split("//", 1)[0])
            if depth or code.startswith("`MW_"):
                depth += code.count("(") - code.count(")")
                continue
            if skip_to:
                if re.match(skip_to, code):
                    skip_to = None
                continue
            if code.startswith("module "):
                skip_to = r"^\);"
            elif code.startswith("`ifndef SYNTHESIS"):
                skip_to = r"^`endif"
            elif re.match(r"^if \(!rst_ni\)", code):
                skip_to = r"^end else"
            if skip_to or not code or SKIP.match(code) or re.search(r"rst_ni|\|->|\|=>|##", code) \
                    or counts[norm(line)] > 1:
                continue
            if (path, norm(line)) in taken or not any(re.search(p, code) for _, p, _ in OPERATORS):
                continue
            rows.append({"unit": unit, "file": path, "line": number, "text": line.strip(),
                         "class": "control" if CONTROL.search(code) else "data"})
    return rows


def shuffled(items, seed, label):
    """shuf with a random source made from the seed, so a draw can be repeated."""
    with tempfile.NamedTemporaryFile(delete=False) as source:
        for counter in range(1 << 15):
            source.write(hashlib.sha256(f"{seed}:{label}:{counter}".encode()).digest())
    out = subprocess.run(["shuf", f"--random-source={source.name}"], input="\n".join(items) + "\n",
                         capture_output=True, text=True, check=True).stdout
    os.unlink(source.name)
    return out.split()


def draw(args):
    existing = read_table()
    taken = {(r["file"], norm(r["old"])) for r in existing}
    units = args.units.split(",")
    picked = []
    for index, unit in enumerate(units):
        share = args.count // len(units) + (index < args.count % len(units))
        pool = candidates(unit, taken)
        for cls, want in (("control", (share + 1) // 2), ("data", share // 2)):
            lines = {f"{c['file']}:{c['line']}": c for c in pool if c["class"] == cls}
            picked += [lines[k] for k in shuffled(sorted(lines), args.seed, f"{unit}:{cls}")[:want]]
            log(f"draw: {unit} {cls}: {len(lines)} candidate lines, {min(want, len(lines))} taken")
    next_id = max((int(r["id"][1:]) for r in existing), default=0) + 1
    with TABLE.open("a") as handle:
        handle.write(f"# Drawn with seed {args.seed}: M{next_id:02d} to M{next_id + len(picked) - 1:02d}\n")
        for ident, row in enumerate(picked, next_id):
            key = int(hashlib.sha256(f"{args.seed}:{row['text']}".encode()).hexdigest(), 16)
            ops = [(n, m) for n, p, _ in OPERATORS for m in re.finditer(p, row["text"])]
            name, match = ops[key % len(ops)]
            new = row["text"][:match.start()] + dict((n, r) for n, _, r in OPERATORS)[name] \
                + row["text"][match.end():]
            fields = [f"M{ident:02d}", row["unit"], row["file"], str(row["line"]), row["class"], name,
                      row["text"], new, f"unit_{row['unit']}", ""]
            handle.write("\t".join(fields) + "\n")
            log("  " + "  ".join(fields[:6]))
    return 0


def find_line(folder, row):
    """The row's file and line index: its own file first, then a unit file it moved to in a split."""
    old = norm(row["old"].split("//", 1)[0])
    for path in [row["file"]] + [p for p in unit_files(row["unit"]) if p != row["file"]]:
        lines = (folder / path).read_text().split("\n") if (folder / path).exists() else []
        # Match the exact text first, then the text with its spacing evened out
        hits = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        hits = hits or [i for i, line in enumerate(lines) if norm(line.split("//", 1)[0]) == old]
        if hits:
            return (path, lines, hits[0]) if len(hits) == 1 else None
    return None


def plant(folder, row):
    """Copy rtl/, dv/ and the Makefile into folder and replace the row's line."""
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    for part in ("rtl", "dv"):
        shutil.copytree(ROOT / part, folder / part)
    shutil.copy2(ROOT / "Makefile", folder / "Makefile")
    found = find_line(folder, row)
    if found is None:
        return None
    path, lines, index = found
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    (folder / path).write_text("\n".join(lines))
    return path


def simulate(row, build, timeout):
    folder = build / row["id"]
    if plant(folder, row) is None:
        return "LINE GONE"
    command = ["make", "--no-print-directory", "unit", f"U={row['unit']}", "BUILD=obj"]
    proc = subprocess.Popen(command, cwd=folder, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, start_new_session=True)
    try:
        output = proc.communicate(timeout=timeout)[0]
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        return "TIMEOUT"
    (folder / "run.log").write_text(output)
    if not (folder / f"obj/unit/{row['unit']}/sim").exists():
        return "BUILD ERROR"
    shutil.rmtree(folder / "obj", ignore_errors=True)
    return "SURVIVED" if proc.returncode == 0 and "TEST PASSED" in output else "KILLED"


def prove(row, build, jobs):
    """eqy of the planted unit file against the product, other modules as black boxes."""
    folder = build / f"eqy_{row['id']}"
    path = plant(folder, row)
    if path is None:
        return "LINE GONE"
    sources = [p for p in (ROOT / f"dv/unit/{row['unit']}/files.f").read_text().split()
               if p.startswith("rtl/") and p.endswith(".sv")]
    top = re.search(r"^module\s+(\w+)", (ROOT / path).read_text(), re.M).group(1)
    boxes = " ".join(Path(p).stem + "$*" for p in sources if p != "rtl/mw_pkg.sv")
    sections = []
    for side, base in (("gold", ROOT), ("gate", folder)):
        files = " ".join(str(base / p) for p in sources)
        sections.append(f"[{side}]\nread_slang --keep-hierarchy -I {base / 'rtl'} {files} --top {top}\n"
                        + (f"blackbox {boxes}\n" if boxes else "") + f"prep -top {top}\nmemory_map\n")
    # Prove the module in one group. Left to split at every matched net, eqy
    # starts a Yosys process for each of up to some thousand partitions, which
    # costs several times the CPU of the proof itself.
    (folder / "boxed.eqy").write_text("\n".join(sections) + "\n[collect *]\ngroup *\n"
                                      + "\n[strategy sat]\nuse sat\ndepth 5\n")
    # Leave out -j under make -j, where eqy's own make takes the partitions'
    # jobs from the job server
    parallel = [] if "--jobserver-auth=" in os.environ.get("MAKEFLAGS", "") else ["-j", str(jobs)]
    proc = subprocess.run(["eqy", *parallel, "-f", "boxed.eqy"], cwd=folder, capture_output=True, text=True,
                          env=dict(os.environ, TMPDIR="/tmp"))
    (folder / "eqy.log").write_text(proc.stdout + proc.stderr)
    return "EQUIVALENT" if proc.returncode == 0 else "NOT PROVED"


def ci_rows():
    units = (MUT / "ci_units.txt").read_text().split()
    return [r for r in read_table() if r["unit"] in units]


def unit_verdict(logs, unit):
    path = Path(logs) / f"unit_{unit}.result"
    return path.read_text().split()[0] if path.exists() and path.read_text().strip() else "NONE"


def check_lists():
    equivalent, waived = reasons("equivalent.txt"), reasons("waived.txt")
    if len(waived) > MAX_WAIVED or not all(waived.values()) or not all(equivalent.values()):
        log(f"mutants: FAILED, at most {MAX_WAIVED} waivers, and every waiver and proof needs a reason")
        return None
    return equivalent, waived


def verdict_line(row, verdict):
    return f"{row['id']:4s} {row['unit']:12s} {row['class']:8s} {row['operator']:14s} {verdict}"


def run(args):
    rows = ci_rows()
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids.split(",")]
    lists = check_lists()
    if lists is None:
        return 1
    equivalent, waived = lists
    build = ROOT / args.build
    build.mkdir(parents=True, exist_ok=True)

    # Plant a row only where its unit passed its own test in this run
    def one(row):
        if unit_verdict(args.unit_logs, row["unit"]) != "PASS":
            verdict = "NOT RUN"
        elif row["id"] in equivalent:
            verdict = prove(row, build, args.jobs)
        else:
            verdict = simulate(row, build, args.timeout)
        if verdict == "SURVIVED" and row["id"] in waived:
            verdict = "WAIVED"
        (build / f"{row['id']}.verdict").write_text(verdict + "\n")
        log(verdict_line(row, verdict))
        return verdict

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = list(pool.map(one, rows))
    return 0 if all(v in PASSING for v in verdicts) else 1


def report(args):
    """Every CI row's verdict from the run, with a tally."""
    lists = check_lists()
    build = ROOT / args.build
    verdicts = {}
    for row in ci_rows():
        path = build / f"{row['id']}.verdict"
        verdicts[row["id"]] = path.read_text().strip() if path.exists() else "NO VERDICT"
        log(verdict_line(row, verdicts[row["id"]]))
    tally = {v: list(verdicts.values()).count(v) for v in set(verdicts.values())}
    log("mutants: " + ", ".join(f"{n} {v}" for v, n in sorted(tally.items())))
    failing = [i for i, v in verdicts.items() if v not in PASSING]
    if failing or lists is None:
        log(f"mutants: FAILED on {', '.join(failing) or 'the lists'}")
        return 1
    return 0


def start_order(args):
    """CI rows as id:unit, longest first by dv/mutants/times.txt, rows without a time ahead."""
    times = {}
    for raw in (MUT / "times.txt").read_text().splitlines() if (MUT / "times.txt").exists() else []:
        parts = raw.split("#", 1)[0].split()
        if len(parts) >= 2:
            times[parts[0]] = float(parts[1])
    rows = sorted(ci_rows(), key=lambda r: -times.get(r["id"], float("inf")))
    print(" ".join(f"{r['id']}:{r['unit']}" for r in rows))
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--units", required=True, help="comma-separated units to draw from")
    p_draw.add_argument("--count", type=int, required=True)
    p_draw.add_argument("--seed", type=int, required=True)
    p_run = sub.add_parser("run")
    p_run.add_argument("--ids", help="comma-separated rows, all rows of the CI units when left out")
    p_run.add_argument("--jobs", type=int, default=1)
    p_run.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per mutant")
    p_run.add_argument("--build", default="build/mutants")
    p_run.add_argument("--unit-logs", default="build/logs", help="folder of the unit_<unit>.result files")
    p_report = sub.add_parser("report")
    p_report.add_argument("--build", default="build/mutants")
    sub.add_parser("list")
    p_prove = sub.add_parser("prove")
    p_prove.add_argument("--ids", required=True)
    p_prove.add_argument("--build", default="build/mutants")
    p_prove.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    if args.command == "draw":
        return draw(args)
    if args.command == "run":
        return run(args)
    if args.command == "report":
        return report(args)
    if args.command == "list":
        return start_order(args)
    rows = {r["id"]: r for r in read_table()}
    verdicts = {i: prove(rows[i], ROOT / args.build, args.jobs) for i in args.ids.split(",")}
    log("\n".join(f"prove: {i} {v}" for i, v in verdicts.items()))
    return 0 if all(v == "EQUIVALENT" for v in verdicts.values()) else 1


if __name__ == "__main__":
    sys.exit(main())
