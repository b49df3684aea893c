#!/usr/bin/env python3
# Mutation tests of the unit testbenches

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
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/table.tsv"
CI_UNITS = ROOT / "dv/mutants/ci_units.txt"
WAIVED = ROOT / "dv/mutants/waived.txt"
EQUIVALENT = ROOT / "dv/mutants/equivalent.txt"
UNITS = ["axi_mux", "csr", "cmd", "mapc", "upd", "blk", "wear", "alloc", "par", "jrnl", "die"]
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]
MAX_WAIVED = 2
BUILD_TIMEOUT = 1800

DESCRIPTION = """\
draw  appends one-line RTL faults to dv/mutants/table.tsv, on lines drawn with
      shuf from a seeded random stream, half in control logic and half in data,
      shared among the units in proportion to their candidate lines. Reset
      branches, declarations, port lists, assertions and lint sinks are left out.
prove checks with eqy that a surviving fault is equivalent to the product, with
      the submodules of the unit as shared black boxes. A fault whose effect
      only a submodule hides is not proved this way.
run   plants each fault of the CI units (dv/mutants/ci_units.txt) in its own
      copy of rtl/, dv/ and the Makefile under build/mutants/<id>/ and runs the
      unit test of its row there, next to one unplanted baseline per unit.

A row is KILLED when the mutant builds and its test then fails by its own check
(nonzero exit, $fatal, an assertion or the testbench watchdog). A row listed in
dv/mutants/equivalent.txt ("<id> <reason>") is proved again in every run instead
of simulated, and it passes as EQUIVALENT only when that proof succeeds. A
SURVIVED row fails the step unless waived in dv/mutants/waived.txt (at most two
lines of "<id> <reason>"). TIMEOUT, BUILD ERROR, LINE GONE, NOT PROVED and a
failing baseline are neither kill nor survivor, and they fail the step too,
because a check that cannot run fails.

With --no-baseline the unplanted runs are left to the unit tests of the same CI
run, and the step fails unless their results file (--unit-results) lists a
PASS for every unit it runs.
"""

HEADER = """\
# Mutation table. Every row is a deliberate bug, planted only in a copy of the
# repository under build/mutants/<id>/ to check that the named unit test
# catches it. Never apply a row to the product.
# Rows are appended by "scripts/mutants.py draw" and never rewritten. A row
# leaves the table only when its mutant does not build or its line is gone.
# The old and new texts are whole source lines without their indentation.
# The status column stays blank, and "scripts/mutants.py run" prints results.
"""

# Fault operators in fixed order: name, pattern, replacement
OPERATORS = [
    ("eq->ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne->eq", r"!=(?!=)", "=="),
    ("and->or", r"&&", "||"),
    ("or->and", r"\|\|", "&&"),
    ("lt->le", r"(?<![<])<(?![<=])", "<="),
    ("le->lt", r"(?<![<>=!])<=", "<"),
    ("gt->ge", r"(?<![-=>|])>(?![>=])", ">="),
    ("ge->gt", r"(?<![>])>=", ">"),
    ("inc->dec", r"(?<=\s)\+ 1'b1\b", "- 1'b1"),
    ("plus1->plus2", r"(?<=\s)\+ 1(?![\d'])", "+ 2"),
    ("minus1->plus1", r"(?<=\s)- 1(?![\d])", "+ 1"),
    ("plus->minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus->plus", r"(?<=\s)-(?=\s)", "+"),
    ("shl->shr", r"<<(?![<=])", ">>"),
    ("shr->shl", r"(?<![>])>>(?![>=])", "<<"),
    ("one->zero", r"(?<![\w'])1'b1(?![\w])", "1'b0"),
    ("zero->one", r"(?<![\w'])1'b0(?![\w])", "1'b1"),
    ("not-removed", r"!(?!=)", ""),
    ("inv-removed", r"~(?![&|^])", ""),
    ("bitor->bitand", r"(?<![|])\|(?![|=-])", "&"),
    ("bitand->bitor", r"(?<![&])&(?![&=])", "|"),
    ("xor->or", r"(?<![~])\^(?!~)", "|"),
    ("fill0->fill1", r"(?<![\w'])'0(?!\w)", "'1"),
    ("fill1->fill0", r"(?<![\w'])'1(?!\w)", "'0"),
]

SKIP_START = re.compile(
    r"^((module|endmodule|import|parameter|localparam|input|output|inout|logic|wire|reg|bit|"
    r"int|integer|genvar|typedef|function|endfunction|task|endtask|always_ff|always_comb|"
    r"always_latch|always|initial|for|generate|endgenerate|endcase|begin|end|else\s+begin|"
    r"assert|assume|cover|property|endproperty|unique\s+case|priority\s+case|case|casez|"
    r"return)\b|[`)#./*])"
)
BLOCK_ONLY = re.compile(r"^(end|begin|end\s+else(\s+begin)?|else(\s+begin)?|\)\s*;?|\);|\}\s*;?)"
                        r"(\s*:\s*\w+)?$")
TYPE_DECL = re.compile(r"^\w+_[te](\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*[,;]$")
INSTANCE = re.compile(r"^\w+\s*(#\s*\(|\w+\s*\()\s*$")
COMPARE = {"eq->ne", "ne->eq", "and->or", "or->and", "lt->le", "le->lt", "gt->ge", "ge->gt"}
CONTROL_LHS = re.compile(r"(valid|ready|state|next|_en\b|enable|fire|full|empty|stall|busy|grant|"
                         r"halt|stop|hit|_we\b|_d\b)")


def log(msg):
    print(msg, flush=True)


# ---------------------------------------------------------------------------
# Candidate lines
# ---------------------------------------------------------------------------

def unit_files(unit):
    """Unit RTL files that its own testbench compiles and instantiates."""
    listed = [ln.strip() for ln in (ROOT / f"dv/unit/{unit}/files.f").read_text().splitlines()]
    listed = [p for p in listed if p.endswith(".sv")]
    sources = {p: (ROOT / p).read_text() for p in listed if (ROOT / p).exists()}
    owned = []
    for path in listed:
        name = Path(path).stem
        if path not in sources or not path.startswith("rtl/mw_"):
            continue
        if not (name.startswith(f"mw_{unit}") or (unit == "upd" and name == "mw_upd_fifo")):
            continue
        if unit != "upd" and name == "mw_upd_fifo":
            continue
        used = name == f"mw_{unit}" or any(
            re.search(rf"^\s*{name}\s*(#|\w)", text, re.M) for p, text in sources.items() if p != path)
        if used:
            owned.append(path)
    return owned


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def depth_at(code, pos, opening, closing):
    return code[:pos].count(opening) - code[:pos].count(closing)


def occurrences(code):
    """Every (operator index, match start, match end) that may be applied to the line."""
    found = []
    for index, (name, pattern, _) in enumerate(OPERATORS):
        for match in re.finditer(pattern, code):
            start = match.start()
            prefix = code[:start]
            if name == "le->lt":
                # A non-blocking assignment is no comparison
                stripped = prefix.strip()
                nested = depth_at(code, start, "(", ")") > 0
                if not nested and ("=" not in prefix and "?" not in prefix):
                    continue
                if re.match(r"^(if|else)\b", stripped) and not nested:
                    continue
            if name in ("plus1->plus2", "minus1->plus1", "inc->dec", "plus->minus", "minus->plus"):
                # Widths of part selects and casts stay as they are
                if depth_at(code, start, "[", "]") > 0 and ":" in code[start:].split("]", 1)[0]:
                    continue
                if re.match(r"[^()]*\)\s*'\(", code[match.end():]):
                    continue
            if name in ("not-removed", "inv-removed") and re.search(r"\brst_ni\b", code[start:start + 12]):
                continue
            found.append((index, start, match.end()))
    return found


def classify(code):
    text = code.strip()
    found = {OPERATORS[index][0] for index, _, _ in occurrences(text)}
    lhs, rhs = (re.split(r"(?<![<>=!])<?=(?!=)", text, 1) + [""])[:2]
    if (re.match(r"^(end\s+)?(else\s+)?(unique\s+|priority\s+)?if\b", text)
            or re.match(r"^[\w\s,']+:(?!:)", text)
            or "?" in text
            or found & COMPARE
            or CONTROL_LHS.search(lhs)
            or re.match(r"^\s*(1'b[01]|!\s*\w+)\s*;", rhs)):
        return "control"
    return "data"


def candidates(unit):
    """Statement lines of a unit with at least one applicable fault."""
    rows = []
    for path in unit_files(unit):
        lines = (ROOT / path).read_text().splitlines()
        counts = {}
        for line in lines:
            counts[line.strip()] = counts.get(line.strip(), 0) + 1
        in_ports = in_typedef = in_macro = in_verif = in_sink = False
        macro_depth = reset_depth = 0
        for number, line in enumerate(lines, 1):
            text = line.strip()
            code = code_part(text)
            if text.startswith("`ifndef SYNTHESIS"):
                in_verif = True
            if in_verif:
                if text.startswith("`endif"):
                    in_verif = False
                continue
            if in_macro:
                macro_depth += code.count("(") - code.count(")")
                in_macro = macro_depth > 0
                continue
            if text.startswith("`MW_"):
                macro_depth = code.count("(") - code.count(")")
                in_macro = macro_depth > 0
                continue
            if text.startswith("module "):
                in_ports = True
            if in_ports:
                if re.search(r"\)\s*;\s*$", code):
                    in_ports = False
                continue
            if text.startswith("typedef"):
                in_typedef = not re.search(r";\s*$", code) or "{" in code and "}" not in code
                continue
            if in_typedef:
                if re.search(r"}\s*\w+\s*;", code):
                    in_typedef = False
                continue
            if reset_depth:
                # The reset branch closes at its own end, even on an "end else" line
                for word in re.findall(r"\b(begin|end)\b", code):
                    reset_depth += 1 if word == "begin" else -1
                    if not reset_depth:
                        break
                if reset_depth:
                    continue
            if re.match(r"^if\s*\(\s*!\s*rst_ni\s*\)\s*begin", code):
                reset_depth = 1
                continue
            if in_sink or re.match(r"^(assign\s+)?unused\w*\s*=", code):
                # Lint sinks of unused inputs carry no function
                in_sink = not code.endswith(";")
                continue
            if not code or "\t" in line or counts[text] != 1:
                continue
            if SKIP_START.match(code) and not re.match(r"^(end\s+)?else\s+if\b", code):
                continue
            if BLOCK_ONLY.match(code) or TYPE_DECL.match(code) or INSTANCE.match(code):
                continue
            if re.search(r"\$(display|error|fatal|warning|info)|\bassert\b|\brst_ni\b", code):
                continue
            if not occurrences(code):
                continue
            rows.append({"unit": unit, "file": path, "line": number, "text": text,
                         "class": classify(code)})
    return rows


# ---------------------------------------------------------------------------
# Draw
# ---------------------------------------------------------------------------

def seeded_stream(seed, label, size=1 << 20):
    """Fixed random bytes for shuf --random-source, from the seed and a label."""
    handle = tempfile.NamedTemporaryFile(prefix="mutants_", delete=False)
    counter = 0
    while counter * 32 < size:
        handle.write(hashlib.sha256(f"{seed}:{label}:{counter}".encode()).digest())
        counter += 1
    handle.close()
    return handle.name


def shuffled(items, seed, label):
    if not items:
        return []
    source = seeded_stream(seed, label)
    try:
        result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                                capture_output=True, text=True, check=True)
    finally:
        os.unlink(source)
    return result.stdout.splitlines()


def apportion(total, weights):
    """Largest-remainder shares of total, at least one for every nonzero weight."""
    sum_weights = sum(weights.values())
    exact = {k: total * w / sum_weights for k, w in weights.items()}
    share = {k: int(v) for k, v in exact.items()}
    for key in sorted(exact, key=lambda k: (share[k] - exact[k], k))[:total - sum(share.values())]:
        share[key] += 1
    for key in [k for k in share if share[k] == 0 and weights[k] > 0]:
        donor = max((k for k in share if share[k] > 1), key=lambda k: (share[k] - exact[k], share[k]))
        share[donor] -= 1
        share[key] = 1
    return share


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for raw in TABLE.read_text().splitlines():
        if not raw or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if fields[0] == "id":
            continue
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def pick_fault(seed, row):
    code = code_part(row["text"])
    found = occurrences(code)
    ops = sorted({op for op, _, _ in found})
    key = int(hashlib.sha256(f"{seed}:{row['file']}:{row['text']}".encode()).hexdigest(), 16)
    op = ops[key % len(ops)]
    spots = [(s, e) for o, s, e in found if o == op]
    start, end = spots[(key // len(ops)) % len(spots)]
    new_code = code[:start] + OPERATORS[op][2] + code[end:]
    comment = row["text"][len(code):]
    return OPERATORS[op][0], (new_code + comment).rstrip()


def draw(args):
    existing = read_table()
    taken = {(r["file"], r["old"]) for r in existing}
    pool = {u: [c for c in candidates(u) if (c["file"], c["text"]) not in taken] for u in UNITS}
    for unit in UNITS:
        ctrl = sum(c["class"] == "control" for c in pool[unit])
        log(f"draw: {unit:8s} {len(pool[unit]):4d} candidate lines ({ctrl} control)")
    if args.count % 2:
        sys.exit("draw: --count must be even to split control and data evenly")

    # Share the draw among units, then split each share into control and data
    share = apportion(args.count, {u: len(pool[u]) for u in UNITS})
    control = {u: share[u] // 2 for u in UNITS}
    odd = [u for u in UNITS if share[u] % 2]
    for unit in shuffled(odd, args.seed, "odd")[:len(odd) // 2]:
        control[unit] += 1
    for unit in UNITS:
        have = sum(c["class"] == "control" for c in pool[unit])
        control[unit] = max(min(control[unit], have), share[unit] - (len(pool[unit]) - have))

    # Shuffle each unit's lines by class and take its share
    picked = []
    for unit in UNITS:
        for cls, want in (("control", control[unit]), ("data", share[unit] - control[unit])):
            lines = {f"{c['file']}:{c['line']}": c for c in pool[unit] if c["class"] == cls}
            order = shuffled(sorted(lines), args.seed, f"{unit}:{cls}")
            picked += [lines[key] for key in order[:want]]
    total_control = sum(p["class"] == "control" for p in picked)
    log(f"draw: {len(picked)} lines, {total_control} control, {len(picked) - total_control} data")

    # Number new rows after the existing ones
    numbers = [int(r["id"][1:]) for r in existing if re.match(r"^M\d+$", r["id"])]
    next_id = max(numbers, default=0) + 1
    out = []
    for row in picked:
        operator, new = pick_fault(args.seed, row)
        out.append([f"M{next_id:02d}", row["unit"], row["file"], str(row["line"]), row["class"],
                    operator, row["text"], new, f"unit_{row['unit']}", ""])
        next_id += 1
    for fields in out:
        log("  " + "  ".join(fields[:6]) + f"\n      - {fields[6]}\n      + {fields[7]}")
    if args.dry_run:
        log("draw: dry run, table not written")
        return 0
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    fresh = not TABLE.exists()
    with TABLE.open("a") as handle:
        if fresh:
            handle.write(HEADER + "\t".join(COLUMNS) + "\n")
        handle.write(f"# Drawn with seed {args.seed}: {out[0][0]} to {out[-1][0]}\n")
        for fields in out:
            handle.write("\t".join(fields) + "\n")
    log(f"draw: appended {len(out)} rows to {TABLE} (seed {args.seed})")
    return 0


# ---------------------------------------------------------------------------
# Run
# ---------------------------------------------------------------------------

def prepare(folder, row=None):
    """Copy the sources into folder and plant the row's fault, if any."""
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    shutil.copytree(ROOT / "dv", folder / "dv")
    shutil.copy2(ROOT / "Makefile", folder / "Makefile")
    if row is None:
        return True
    target = folder / row["file"]
    if not target.exists():
        return False
    lines = target.read_text().split("\n")
    hits = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
    if len(hits) != 1:
        return False
    indent = lines[hits[0]][:len(lines[hits[0]]) - len(lines[hits[0]].lstrip())]
    lines[hits[0]] = indent + row["new"]
    target.write_text("\n".join(lines))
    return True


def run_one(name, unit, row, build, timeout, threads, keep):
    folder = build / name
    start = time.time()
    if not prepare(folder, row):
        return name, "LINE GONE", 0.0
    command = ["make", "--no-print-directory", "unit", f"U={unit}", "BUILD=obj", f"JOBS={threads}"]
    logfile = folder / "run.log"
    binary = folder / f"obj/unit/{unit}/sim"
    with logfile.open("w") as handle:
        proc = subprocess.Popen(command, cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                                start_new_session=True)
        # Time the build and the simulation separately, from when the binary appears
        sim_start = None
        while True:
            try:
                code = proc.wait(timeout=1)
                break
            except subprocess.TimeoutExpired:
                pass
            now = time.time()
            if sim_start is None and binary.exists():
                sim_start = now
            if (sim_start and now - sim_start > timeout) or now - start > BUILD_TIMEOUT:
                os.killpg(proc.pid, signal.SIGKILL)
                proc.wait()
                code = None
                break
    elapsed = time.time() - start
    output = logfile.read_text(errors="replace")
    built = binary.exists()
    if (folder / f"obj/unit/{unit}/build.log").exists():
        shutil.copy2(folder / f"obj/unit/{unit}/build.log", folder / "build.log")
    if not keep:
        shutil.rmtree(folder / "obj", ignore_errors=True)
    if code is None:
        return name, "TIMEOUT", elapsed
    if not built:
        return name, "BUILD ERROR", elapsed
    passed = code == 0 and "TEST PASSED" in output
    if row is None:
        return name, "PASS" if passed else "FAIL", elapsed
    return name, "SURVIVED" if passed else "KILLED", elapsed


def read_reasons(path):
    """Lines of "<id> <reason>", with comments after #."""
    reasons = {}
    if path.exists():
        for raw in path.read_text().splitlines():
            raw = raw.split("#", 1)[0].strip()
            if raw:
                parts = raw.split(None, 1)
                reasons[parts[0]] = parts[1] if len(parts) > 1 else ""
    return reasons


def read_unit_results(path):
    """Verdicts of the unit tests from scripts/run_tests.sh, as {unit: verdict}."""
    results = {}
    for raw in path.read_text().splitlines():
        fields = raw.split()
        if len(fields) == 2 and fields[1].startswith("unit_"):
            results[fields[1][5:]] = fields[0]
    return results


def run(args):
    rows = read_table()
    if args.units:
        units = [u for u in args.units.split(",") if u]
    elif CI_UNITS.exists():
        units = [u.strip() for u in CI_UNITS.read_text().splitlines() if u.strip() and not u.startswith("#")]
    else:
        log(f"run: FAILED, {CI_UNITS.relative_to(ROOT)} is missing")
        return 1
    unknown = [u for u in units if u not in UNITS]
    if unknown:
        sys.exit(f"run: unknown units {', '.join(unknown)}")
    selected = [r for r in rows if r["unit"] in units]
    if args.ids:
        selected = [r for r in selected if r["id"] in args.ids.split(",")]
    threads = args.threads or max(1, (os.cpu_count() or 4) // args.jobs)
    log(f"run: {len(selected)} of {len(rows)} rows, units {', '.join(units) or 'none'}, "
        f"{args.jobs} at a time, {threads} threads each, timeout {args.timeout} s")
    if not selected:
        log("run: nothing to run")
        return 0

    # Take the unplanted results from the unit tests of this CI run, or run baselines
    build = Path(args.build) if Path(args.build).is_absolute() else ROOT / args.build
    if args.no_baseline:
        results_file = Path(args.unit_results)
        if not results_file.is_absolute():
            results_file = ROOT / results_file
        if not results_file.exists():
            log(f"run: FAILED, {results_file} is missing, so the unit tests did not run first")
            return 1
        unit_results = read_unit_results(results_file)
        missing = sorted({r["unit"] for r in selected if unit_results.get(r["unit"]) != "PASS"})
        if missing:
            log(f"run: FAILED, {results_file} has no PASS for {', '.join(missing)}")
            return 1
        log(f"run: unit tests passed for every unit, as {results_file} reports")

    # Prove listed rows again instead of simulating them
    equivalent = read_reasons(EQUIVALENT)
    jobs = []
    if not args.no_baseline:
        jobs += [(f"base_{u}", u, None) for u in sorted({r["unit"] for r in selected})]
    jobs += [(r["id"], r["unit"], r) for r in selected]

    # Start the proofs first, because each takes longer than a unit test
    jobs.sort(key=lambda job: job[0] not in equivalent)
    results = {}
    started = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = []
        for name, unit, row in jobs:
            if row is not None and name in equivalent:
                futures.append(pool.submit(prove_job, row, build))
            else:
                futures.append(pool.submit(run_one, name, unit, row, build, args.timeout, threads, args.keep))
        units_of = {name: unit for name, unit, _ in jobs}
        for done, future in enumerate(concurrent.futures.as_completed(futures), 1):
            name, verdict, elapsed = future.result()
            results[name] = (verdict, elapsed)
            log(f"[{done:2d}/{len(jobs)}] {name:12s} {units_of[name]:8s} {verdict:11s} {elapsed:6.0f} s")
    wall = time.time() - started

    # Judge every row against its baseline, the proofs and the waivers
    waivers = read_reasons(WAIVED)
    verdicts = {}
    log("\nid   unit     class    operator       file:line                      result")
    for row in selected:
        verdict = results[row["id"]][0]
        base = results.get(f"base_{row['unit']}", ("PASS", 0))[0]
        if base != "PASS" and verdict in ("KILLED", "SURVIVED"):
            verdict = "NO BASELINE"
        if verdict == "SURVIVED" and waivers.get(row["id"]):
            verdict = "WAIVED"
        verdicts[row["id"]] = verdict
        where = f"{row['file']}:{row['line']}"
        log(f"{row['id']:4s} {row['unit']:8s} {row['class']:8s} {row['operator']:14s} {where:30s} {verdict}")
    for name in sorted(n for n in results if n.startswith("base_")):
        log(f"baseline {name[5:]}: {results[name][0]} in {results[name][1]:.0f} s")
    tally = {}
    for verdict in verdicts.values():
        tally[verdict] = tally.get(verdict, 0) + 1
    log("\nsummary: " + ", ".join(f"{v} {n}" for v, n in sorted(tally.items()))
        + f" of {len(selected)} rows, wall time {wall:.0f} s with {args.jobs} jobs")
    failing = [name for name, verdict in verdicts.items() if verdict not in ("KILLED", "WAIVED", "EQUIVALENT")]
    if len(waivers) > MAX_WAIVED or any(not r for r in waivers.values()):
        log(f"run: FAILED, {WAIVED.relative_to(ROOT)} must list at most {MAX_WAIVED} ids, each with a reason")
        return 1
    if any(not r for r in equivalent.values()):
        log(f"run: FAILED, every id in {EQUIVALENT.relative_to(ROOT)} needs a reason")
        return 1
    if failing:
        log(f"run: FAILED on {', '.join(failing)}. A survivor needs a stronger test or an equivalence "
            "proof, and a timeout, build error, missing line, failed proof or failing baseline fails "
            "the step too, because a check that cannot run fails.")
        return 1
    log("run: every mutant killed or proved equivalent")
    return 0


# ---------------------------------------------------------------------------
# Prove
# ---------------------------------------------------------------------------

def unit_sources(row):
    listed = [ln.strip() for ln in (ROOT / f"dv/unit/{row['unit']}/files.f").read_text().splitlines()]
    return [p for p in listed if p.startswith("rtl/") and p.endswith(".sv")]


def prove_boxed(row, folder, gold, top, sources):
    """eqy with the submodules as black boxes, because both sides share them."""
    others = [Path(p).stem + "$*" for p in sources if p != "rtl/mw_pkg.sv"]
    sections = []
    for side, base in (("gold", gold), ("gate", folder)):
        files = " ".join(str(base / p) for p in sources)
        sections.append(f"[{side}]\nread_slang --keep-hierarchy -I {base / 'rtl'} {files} --top {top}\n"
                        + (f"blackbox {' '.join(others)}\n" if others else "")
                        + f"prep -top {top}\nmemory_map\n")
    config = folder / "boxed.eqy"
    config.write_text("\n".join(sections) + "\n[strategy sat]\nuse sat\ndepth 5\n")
    env = dict(os.environ, TMPDIR="/tmp")
    proc = subprocess.run(["eqy", "-f", config.name], cwd=folder, env=env, capture_output=True, text=True)
    (folder / "eqy.log").write_text(proc.stdout + proc.stderr)
    failed = [line.split("] ", 1)[-1] for line in proc.stdout.splitlines()
              if "Failed to prove" in line and "partition" in line]
    return proc.returncode == 0, failed


def prove_one(row, build):
    """Prove one row equivalent to the product."""
    folder = build / f"eqy_{row['id']}"
    if not prepare(folder, row):
        return "LINE GONE"

    # Take the product from the mutant's own copy, so both sides come from one moment
    gold = folder / "gold"
    shutil.copytree(folder / "rtl", gold / "rtl")
    target = gold / row["file"]
    lines = target.read_text().split("\n")
    planted = [i for i, line in enumerate(lines) if line.strip() == row["new"]]
    lines[planted[0]] = lines[planted[0]].replace(row["new"], row["old"])
    target.write_text("\n".join(lines))
    sources = unit_sources(row)
    top = re.search(r"^module\s+(\w+)", (gold / row["file"]).read_text(), re.M).group(1)
    log(f"prove: {row['id']} {row['file']}:{row['line']} on {top}, submodules as black boxes")
    proved, failed = prove_boxed(row, folder, gold, top, sources)
    for line in failed:
        log(f"  {row['id']}: {line}")
    return "EQUIVALENT" if proved else "NOT PROVED"


def prove_job(row, build):
    start = time.time()
    verdict = prove_one(row, build)
    return row["id"], verdict, time.time() - start


def prove(args):
    """Check that the mutant of each row is equivalent to the product."""
    rows = {r["id"]: r for r in read_table()}
    build = Path(args.build) if Path(args.build).is_absolute() else ROOT / args.build
    failed = []
    for ident in args.ids.split(","):
        verdict = prove_one(rows[ident], build)
        log(f"prove: {ident} {verdict} (logs in {build / ('eqy_' + ident)})")
        if verdict != "EQUIVALENT":
            failed.append(ident)
    return 1 if failed else 0


def main():
    global TABLE
    parser = argparse.ArgumentParser(description=DESCRIPTION, formatter_class=argparse.RawDescriptionHelpFormatter)
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw", help="append drawn faults to the table")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", type=int, default=20261220)
    p_draw.add_argument("--dry-run", action="store_true", help="print the draw without writing")
    p_run = sub.add_parser("run", help="plant and test the faults of the CI units")
    p_run.add_argument("--units", help="comma-separated units, instead of dv/mutants/ci_units.txt")
    p_run.add_argument("--ids", help="comma-separated row ids within those units")
    p_run.add_argument("--jobs", type=int, default=4, help="mutants built at a time")
    p_run.add_argument("--threads", type=int, default=0, help="Verilator threads per mutant")
    p_run.add_argument("--timeout", type=int, default=120,
                       help="wall-clock seconds of simulation per mutant, after its build")
    p_run.add_argument("--build", default="build/mutants", help="folder for the mutant copies")
    p_run.add_argument("--no-baseline", action="store_true",
                       help="take the unplanted results from --unit-results instead of running them")
    p_run.add_argument("--unit-results", default="build/logs/unit_results.txt",
                       help="unit test verdicts written by scripts/run_tests.sh (default %(default)s)")
    p_run.add_argument("--keep", action="store_true", help="keep the Verilator output")
    p_prove = sub.add_parser("prove", help="prove surviving mutants equivalent with eqy")
    p_prove.add_argument("--ids", required=True, help="comma-separated row ids")
    p_prove.add_argument("--build", default="build/mutants", help="folder for the mutant copies")
    for sub_parser in (p_draw, p_run, p_prove):
        sub_parser.add_argument("--table", default=str(TABLE), help="table file (default %(default)s)")
    args = parser.parse_args()
    TABLE = Path(args.table).resolve()
    return {"draw": draw, "run": run, "prove": prove}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
