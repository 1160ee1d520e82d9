#!/usr/bin/env python3
import argparse
import fcntl
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
WORK = ROOT / "build/mutants"
EQUIV_SCRIPT = ROOT / "dv/mutants/equiv/equiv.tcl"
COLUMNS = ["id", "file", "line", "old", "new", "class", "test", "status", "note"]
PREAMBLE = [
    "# Deliberate test bugs. Each row is one fault that is applied only to a",
    "# copy of the repository under build/mutants/<id>/ and never to the working",
    "# tree. Rows are drawn by scripts/mutants.py draw and never redrawn.",
]
SEEDS = [1, 2, 3]
SIM_TIMEOUT = 300
RUN_TIMEOUT = 1200
PROOF_TIMEOUT = 1800
MAX_WAIVED_SHARE = 0.05
PROVED = "proved equivalent by make mutants-equiv"

# fault operators, in a fixed order
OPERATORS = [
    ("eq", re.compile(r"(?<![=!])==(?!=)"), "!="),
    ("lt", re.compile(r"(?<![<=!])<(?![<=])"), "<="),
    ("gt", re.compile(r"(?<![->=])>(?![>=])"), ">="),
    ("and", re.compile(r"(?<!&)&(?![&=])"), "|"),
    ("logic-and", re.compile(r"&&"), "||"),
    ("add", re.compile(r"(?<!\+)\+(?![+:=])"), "-"),
    ("const", re.compile(r"1'b1"), "1'b0"),
    ("not", re.compile(r"~|!(?!=)"), ""),
    ("index", re.compile(r"(?<=\w)\[([^\[\]:]+)\]"), None),
    ("ternary", re.compile(r"\?\s*([^?:;()]+?)\s*:\s*([^?:;()]+?)\s*(?=[);])"), None),
]

DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|int|integer|input|output|inout|parameter|localparam|typedef|"
    r"import|module|endmodule|function|endfunction|task|endtask|genvar|package|endpackage|"
    r"struct|enum|union|for|always\w*|case\w*|initial|`|\.|\w+_[tes]\s+\w|\w+\s*#\s*\()"
)
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(")
ASSIGNMENT = re.compile(r"(<=|(?<![=!<>])=(?!=))")
NOT_LOGIC = re.compile(r"\b(assert|assume|cover|property|sequence|i_rst_n)\b|\$\w+")
CONTROL_NAME = re.compile(
    r"valid|ready|state|count|cnt|ptr|head|tail|full|empty|busy|done|_en\b|enable|sel|grant|"
    r"req|ack|pop|push|last|first|start|stop|drop|hold|flag|credit|pending|match|hit|miss|"
    r"idle|stall|error|wait|mode|phase|lock|fire|_ok\b"
)


def read_table():
    if not TABLE.exists():
        sys.exit(f"error: {TABLE.relative_to(ROOT)} is missing")
    rows = []
    for text in TABLE.read_text().splitlines():
        if not text or text.startswith("#") or text.startswith("id\t"):
            continue
        fields = text.split("\t")
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    lines = PREAMBLE + ["\t".join(COLUMNS)]
    lines += ["\t".join(str(row[column]) for column in COLUMNS) for row in rows]
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    TABLE.write_text("\n".join(lines) + "\n")


def logic_lines(path):
    in_header = in_comment = False
    skip_depth = 0
    for number, text in enumerate(path.read_text().splitlines(), 1):
        code = re.sub(r"//.*", "", text).strip()
        if in_comment:
            in_comment = "*/" not in code
            continue
        if code.startswith("/*"):
            in_comment = "*/" not in code
            continue

        # assertions sit in ifndef SYNTHESIS blocks
        if re.match(r"`ifn?def", code):
            if skip_depth or "SYNTHESIS" in code:
                skip_depth += 1
            continue
        if code.startswith("`endif"):
            skip_depth = max(0, skip_depth - 1)
            continue
        if skip_depth:
            continue

        if code.startswith("module"):
            in_header = True
        if in_header:
            in_header = code != ");"
            continue
        if not code or DECLARATION.match(code) or NOT_LOGIC.search(code):
            continue
        if CONDITION.match(code):
            yield number, text, "control", code
        elif ASSIGNMENT.search(code) and code.endswith(";"):
            target = ASSIGNMENT.split(code, 1)[0]
            kind = "control" if CONTROL_NAME.search(target) else "data"
            yield number, text, kind, code


def mutations(text):
    # only the right-hand side of an assignment is changed
    match = None if CONDITION.match(text) else ASSIGNMENT.search(text)
    start = match.end() if match else 0
    head, tail = text[:start], text[start:]
    found = []
    for name, pattern, replacement in OPERATORS:
        hit = pattern.search(tail)
        if not hit:
            continue
        if name == "index":
            new = f"[{hit.group(1)} + 1]"
        elif name == "ternary":
            new = f"? {hit.group(2)} : {hit.group(1)}"
        else:
            new = replacement
        found.append((name, head + tail[: hit.start()] + new + tail[hit.end() :]))
    return found


def random_source(unit):
    path = WORK / f"random-{unit}.bin"
    path.parent.mkdir(parents=True, exist_ok=True)
    block = hashlib.sha256(f"drabant-fh mutants {unit}".encode()).digest()
    chunks = []
    for _ in range(32768):
        block = hashlib.sha256(block).digest()
        chunks.append(block)
    path.write_bytes(b"".join(chunks))
    return path


def shuffle(items, count, source):
    if count <= 0 or not items:
        return []
    keys = [f"{file}:{number}" for file, number, *_ in items]
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(keys) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    chosen = set(result.stdout.split())
    picked = [item for item in items if f"{item[0]}:{item[1]}" in chosen]
    return sorted(picked, key=lambda item: keys.index(f"{item[0]}:{item[1]}"))


def draw(unit, count):
    rows = read_table() if TABLE.exists() else []
    files = sorted((ROOT / "rtl" / unit).glob("*.sv"))
    if not files:
        sys.exit(f"error: no RTL in rtl/{unit}/")
    taken = {(row["file"], row["old"]) for row in rows}

    candidates = {"control": [], "data": []}
    for path in files:
        relative = str(path.relative_to(ROOT))
        for number, text, kind, code in logic_lines(path):
            if (relative, text.strip()) in taken:
                continue
            options = mutations(code)
            if options:
                candidates[kind].append((relative, number, text, options))

    # keep each unit at half control rows
    own = [row for row in rows if row["file"].startswith(f"rtl/{unit}/")]
    control_target = (len(own) + count + 1) // 2
    control = min(count, max(0, control_target - sum(r["class"] == "control" for r in own)))
    control = min(control, len(candidates["control"]))
    data = min(count - control, len(candidates["data"]))
    control = min(count - data, len(candidates["control"]))

    source = random_source(unit)
    picked = [("control", item) for item in shuffle(candidates["control"], control, source)]
    picked += [("data", item) for item in shuffle(candidates["data"], data, source)]
    if len(picked) < count:
        print(f"note: only {len(picked)} lines of rtl/{unit}/ can take a fault")

    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for kind, (relative, number, text, options) in picked:
        digest = hashlib.sha256(f"{relative}:{number}:{text}".encode()).digest()
        name, new = options[digest[0] % len(options)]
        indent = text[: len(text) - len(text.lstrip())]
        seed = SEEDS[(next_id - 1) % len(SEEDS)]
        rows.append(
            {
                "id": f"M{next_id:03d}",
                "file": relative,
                "line": number,
                "old": text.strip(),
                "new": (indent + new).strip(),
                "class": kind,
                "test": f"test-{unit} SEEDS={seed}",
                "status": "new",
                "note": name,
            }
        )
        print(f"M{next_id:03d} {relative}:{number} {kind} {name}")
        next_id += 1
    write_table(rows)


def record(row):
    # merge one outcome into the table on disk, so that a stopped or parallel run loses no row
    with open(TABLE, "a") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        rows = read_table()
        for stored in rows:
            if stored["id"] == row["id"]:
                stored.update(status=row["status"], note=row["note"])
        write_table(rows)


def locate(lines, number, old):
    if 0 < number <= len(lines) and lines[number - 1].strip() == old:
        return number
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == old]
    return min(matches, key=lambda found: abs(found - number)) if matches else None


def mutate(path, row):
    # the row's line with its new text, or None when the line is gone
    lines = path.read_text().split("\n")
    number = locate(lines, int(row["line"]), row["old"])
    if number is None:
        return None
    text = lines[number - 1]
    lines[number - 1] = text[: len(text) - len(text.lstrip())] + row["new"]
    return "\n".join(lines)


def prune():
    rows = read_table()
    for row in rows:
        if row["status"] == "dropped":
            continue
        path = ROOT / row["file"]
        lines = path.read_text().split("\n") if path.exists() else []
        if locate(lines, int(row["line"]), row["old"]) is None:
            row["status"] = "dropped"
            row["note"] = "line gone" if path.exists() else "line gone, file removed"
            print(f"{row['id']} {row['file']}:{row['line']} dropped, line gone")
    write_table(rows)


def run_one(row):
    copy = WORK / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git", "obj_dir"))

    path = copy / row["file"]
    if not path.exists():
        return "dropped", "line gone, file removed"
    text = mutate(path, row)
    if text is None:
        return "dropped", "line gone"
    path.write_text(text)

    target, seeds = row["test"].split()
    seed = seeds.split("=")[1]
    unit = target.removeprefix("test-")
    command = ["make", "--no-print-directory", "-C", str(copy), seeds, f"SIM_TIMEOUT={SIM_TIMEOUT}", target]

    # share the compiler cache of the working tree, since the copy starts without a build
    environment = dict(os.environ, CCACHE_DIR=os.environ.get("CCACHE_DIR", str(ROOT / "build/ccache")))
    try:
        subprocess.run(command, capture_output=True, timeout=RUN_TIMEOUT, env=environment)
    except subprocess.TimeoutExpired:
        return "not-a-kill", f"time-out after {RUN_TIMEOUT} s"
    result = copy / "build/results" / f"{unit}.{seed}.result"
    if not result.exists():
        return "not-a-kill", "no result written"
    status, kind, *_ = result.read_text().split() + ["", ""]
    if status == "PASS":
        proved, detail = prove_one(row)
        print(f"{row['id']} survived, equivalence proof: {detail}", flush=True)
        return ("equivalent", PROVED) if proved else ("survived", "")
    if kind == "check":
        log = copy / "build/results" / f"{unit}.{seed}.log"
        reports = [text for text in log.read_text(errors="replace").splitlines() if "%Fatal" in text or "%Error" in text]
        return "killed", re.sub(r"\s+", " ", reports[0])[:80] if reports else "exit without PASS"
    if kind == "build":
        return "dropped", "does not build"
    return "not-a-kill", kind


def prove_one(row):
    # the module of the row's file, original against mutant, in Yosys
    unit = row["file"].split("/")[1]
    top = Path(row["file"]).stem
    work = WORK / "equiv" / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    (work / "gate").mkdir(parents=True)

    listing = ROOT / "dv" / unit / "tb.f"
    sources = [text.strip() for text in listing.read_text().splitlines()] if listing.exists() else []
    sources = [text for text in sources if text.startswith("rtl/")]
    if row["file"] not in sources:
        return False, f"failed, {row['file']} is not in dv/{unit}/tb.f"
    text = mutate(ROOT / row["file"], row)
    if text is None:
        return False, "failed, line gone"
    mutant = work / "gate" / Path(row["file"]).name
    mutant.write_text(text)
    gold = [str(ROOT / source) for source in sources]
    gate = [str(mutant) if source == row["file"] else str(ROOT / source) for source in sources]
    (work / "gold.f").write_text("\n".join(gold) + "\n")
    (work / "gate.f").write_text("\n".join(gate) + "\n")

    log = work / "equiv.log"
    environment = dict(
        os.environ,
        EQUIV_TOP=top,
        EQUIV_GOLD=str(work / "gold.f"),
        EQUIV_GATE=str(work / "gate.f"),
        TMPDIR=os.environ.get("TMPDIR", "/tmp"),
    )
    command = ["yosys", "-q", "-l", str(log), "-c", str(EQUIV_SCRIPT)]
    start = time.monotonic()
    try:
        result = subprocess.run(command, capture_output=True, timeout=PROOF_TIMEOUT, env=environment)
    except subprocess.TimeoutExpired:
        return False, f"undecided after {PROOF_TIMEOUT} s"
    except FileNotFoundError:
        return False, "failed, yosys not found"
    seconds = round(time.monotonic() - start)
    if result.returncode == 0 and "Equivalence successfully proven!" in log.read_text(errors="replace"):
        return True, f"proved equivalent in {seconds} s"
    return False, f"failed after {seconds} s, see {log.relative_to(ROOT)}"


def prove(ids, jobs):
    rows = read_table()
    if ids:
        selected = [row for row in rows if row["id"] in ids]
        missing = set(ids) - {row["id"] for row in selected}
        if missing:
            sys.exit(f"error: no rows {' '.join(sorted(missing))}")
    else:
        selected = [row for row in rows if row["status"] == "equivalent"]
        if not selected:
            print("no row is marked equivalent")

    failed = 0
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(prove_one, row): row for row in selected}
        for future in as_completed(futures):
            row = futures[future]
            proved, detail = future.result()
            print(f"{row['id']:6} {row['file']:34} {detail}", flush=True)
            if proved:
                row["status"], row["note"] = "equivalent", PROVED
                record(row)
                continue
            failed += 1
            if row["status"] == "equivalent":
                row["status"], row["note"] = "survived", "equivalence proof failed"
                record(row)
    print(f"{len(selected) - failed} proved, {failed} not proved")
    return 1 if failed else 0


def sample(rows, every):
    # a fixed share of each unit, so that rows drawn later never move a row in or out
    position = {}
    picked = []
    for row in rows:
        unit = row["file"].split("/")[1]
        if position.get(unit, 0) % every == 0:
            picked.append(row)
        position[unit] = position.get(unit, 0) + 1
    return picked


def run(ids, units, jobs, every):
    rows = read_table()
    if ids:
        # in the order given
        selected = sorted((row for row in rows if row["id"] in ids), key=lambda row: ids.index(row["id"]))
        missing = set(ids) - {row["id"] for row in selected}
        if missing:
            sys.exit(f"error: no rows {' '.join(sorted(missing))}")
    else:
        selected = [row for row in rows if row["file"].split("/")[1] in units]
        if not units:
            print("no unit is enabled for mutants")
        empty = [unit for unit in units if not any(row["file"].split("/")[1] == unit for row in rows)]
        if empty:
            sys.exit(f"error: no rows drawn for {' '.join(empty)}")
        if every > 1:
            selected = [row for row in sample(rows, every) if row in selected]
            print(f"every {every}th row of each unit: {len(selected)} of {len(rows)} rows")
    selected = [row for row in selected if row["status"] != "dropped"]

    passed = failed = 0
    waived = [row for row in rows if row["note"].startswith("waived")]
    print(f"{'id':6} {'file':34} {'line':>5} {'class':8} {'test':20} status", flush=True)
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_one, row): row for row in selected}
        for future in as_completed(futures):
            row = futures[future]
            status, note = future.result()
            if not (status == "survived" and row["note"].startswith("waived")):
                row["note"] = note
            row["status"] = status
            record(row)
            if status in ("killed", "equivalent") or (status == "survived" and row in waived):
                passed += 1
            elif status != "dropped":
                failed += 1
            shown = f"{status} ({row['note']})" if row["note"] else status
            print(f"{row['id']:6} {row['file']:34} {row['line']:>5} {row['class']:8} {row['test']:20} {shown}", flush=True)
    rows = read_table()
    waived = [row for row in rows if row["note"].startswith("waived")]

    live = sum(row["status"] != "dropped" for row in rows)
    if len(waived) > MAX_WAIVED_SHARE * live:
        print(f"error: {len(waived)} of {live} rows are waived, at most {MAX_WAIVED_SHARE:.0%} may be")
        failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description="one-line RTL faults run against the unit tests")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_command = commands.add_parser("draw")
    draw_command.add_argument("unit")
    draw_command.add_argument("count", type=int)
    commands.add_parser("prune")
    prove_command = commands.add_parser("prove")
    prove_command.add_argument("ids", nargs="*")
    prove_command.add_argument("--jobs", type=int, default=1)
    run_command = commands.add_parser("run")
    run_command.add_argument("ids", nargs="*")
    run_command.add_argument("--units", default="")
    run_command.add_argument("--jobs", type=int, default=1)
    run_command.add_argument("--every", type=int, default=1)
    arguments = parser.parse_args()

    if arguments.command == "draw":
        draw(arguments.unit, arguments.count)
        return 0
    if arguments.command == "prune":
        prune()
        return 0
    if arguments.command == "prove":
        return prove(arguments.ids, arguments.jobs)
    return run(arguments.ids, arguments.units.split(), arguments.jobs, arguments.every)


if __name__ == "__main__":
    sys.exit(main())
