#!/usr/bin/env python3
import argparse
import fcntl
import hashlib
import heapq
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
WORK = ROOT / "build/mutants"
EQUIV_CONFIG = ROOT / "dv/mutants/equiv/mutant.eqy"
COLUMNS = ["id", "file", "line", "old", "new", "class", "test", "status", "note"]
PREAMBLE = [
    "# Deliberate test bugs. Each row is one fault that is applied only to a",
    "# copy of the repository under build/mutants/ and never to the working",
    "# tree. Rows are drawn by scripts/mutants.py draw and never redrawn. A row",
    "# whose line went while its logic stayed in the design comes back as a new",
    "# row, with the same fault on the line that now does its job and a note",
    "# naming the dropped row.",
]
ORIGIN = re.compile(r"back from M\d+, ")
SEEDS = [1, 2, 3]
# A run is limited by processor time, so that a loaded machine does not cut it short, and by a wall
# time that only a hung run reaches.
SIM_TIMEOUT = 300
SIM_WALL_TIMEOUT = 1800
RUN_TIMEOUT = 2400
PROOF_TIMEOUT = 1800
MAX_WAIVED = 2
PROVED = "proved equivalent by make mutants-equiv"

# -O1 as in the unit tests gave the lowest build-plus-run time, except in the two largest models,
# where -Og saves more in the build than it loses in the runs
SCHEMA_OPT = "-O1"
SCHEMA_OPT_UNITS = {"gap": "-Og", "out": "-Og"}
SELECTOR_PACKAGE = "dfh_mutant_pkg"
SELECTOR = f"{SELECTOR_PACKAGE}::selected"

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


def apply(row_id):
    # the row's file with its fault, as the runner applies it, for proofs that build their own copies
    rows = [row for row in read_table() if row["id"] == row_id]
    if not rows:
        sys.exit(f"error: no row {row_id}")
    text = mutate(ROOT / rows[0]["file"], rows[0])
    if text is None:
        sys.exit(f"error: the line of {row_id} is gone from {rows[0]['file']}")
    sys.stdout.write(text)
    return 0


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


def stop(group):
    try:
        os.killpg(group, signal.SIGKILL)
    except ProcessLookupError:
        pass


def execute(command, timeout, log, cwd=None, environment=None, cpu_limit=None):
    # The command runs in its own process group, so that a time-out stops everything it started. Its
    # processor limit is set on the started process rather than in a preexec_fn, which is not safe
    # beside the worker threads, and counts the time it has already used.
    start = time.monotonic()
    with open(log, "w") as output:
        process = subprocess.Popen(
            command, cwd=cwd, env=environment, stdout=output, stderr=subprocess.STDOUT, start_new_session=True
        )
        if cpu_limit:
            try:
                resource.prlimit(process.pid, resource.RLIMIT_CPU, (cpu_limit, cpu_limit + 5))
            except ProcessLookupError:
                pass
        expired = threading.Event()

        def expire():
            expired.set()
            stop(process.pid)

        timer = threading.Timer(timeout, expire)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    if expired.is_set():
        stop(process.pid)
    return {
        "code": process.returncode,
        "expired": expired.is_set(),
        "wall": time.monotonic() - start,
        "cpu": usage.ru_utime + usage.ru_stime,
    }


def first_report(log):
    reports = [text for text in log.read_text(errors="replace").splitlines() if "%Fatal" in text or "%Error" in text]
    return re.sub(r"\s+", " ", reports[0])[:80] if reports else "exit without PASS"


def survivor(row):
    # a waived row keeps its waiver, and any other survivor gets its equivalence proof
    if row["note"].startswith("waived"):
        return "survived", row["note"]
    proved, detail = prove_one(row)
    print(f"{row['id']} survived, equivalence proof: {detail}", flush=True)
    return ("equivalent", PROVED) if proved else ("survived", "")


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
    outcome = execute(command, RUN_TIMEOUT, copy / "make.log", environment=environment)
    if outcome["expired"]:
        return "not-a-kill", f"time-out after {RUN_TIMEOUT} s"
    result = copy / "build/results" / f"{unit}.{seed}.result"
    if not result.exists():
        return "not-a-kill", "no result written"
    status, kind, *_ = result.read_text().split() + ["", ""]
    if status == "PASS":
        return survivor(row)
    if kind == "check":
        return "killed", first_report(copy / "build/results" / f"{unit}.{seed}.log")
    if kind == "build":
        return "dropped", "does not build"
    return "not-a-kill", kind


def prove_one(row):
    # the module of the row's file, original against mutant, in eqy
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

    # the configuration names its scripts from the repository root
    log = work / "eqy.log"
    output = work / "eqy"
    environment = dict(
        os.environ,
        EQUIV_TOP=top,
        EQUIV_GOLD=str(work / "gold.f"),
        EQUIV_GATE=str(work / "gate.f"),
        TMPDIR=os.environ.get("TMPDIR", "/tmp"),
    )
    command = ["eqy", "-f", "-j", "1", "-d", str(output), str(EQUIV_CONFIG)]
    try:
        outcome = execute(command, PROOF_TIMEOUT, log, cwd=ROOT, environment=environment)
    except FileNotFoundError:
        return False, "failed, eqy not found"
    seconds = round(outcome["wall"])
    if outcome["expired"]:
        return False, f"undecided after {PROOF_TIMEOUT} s"

    # eqy leaves a file named after its verdict, and only PASS with exit code 0 is a proof
    verdicts = [name for name in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT") if (output / name).exists()]
    verdict = verdicts[0] if len(verdicts) == 1 else "no verdict"
    done = "DONE (PASS, rc=0)" in log.read_text(errors="replace")
    if outcome["code"] == 0 and verdict == "PASS" and done:
        return True, f"proved equivalent in {seconds} s"
    return False, f"not proved, eqy {verdict} after {seconds} s, see {log.relative_to(ROOT)}"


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
            # A killed row that proves equivalent keeps its kill, since its test saw a difference that
            # the module proof does not, such as a signal that only an assertion reads.
            if proved and row["status"] == "killed":
                print(f"{row['id']} is killed by its test, and its proof is not recorded", flush=True)
                continue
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


# mutant schemata

LABEL = re.compile(r"^(?P<label>(?:default|[\w'$]+(?:::\w+)?)(?:\s*,\s*[\w'$]+(?:::\w+)?)*)\s*:(?![:=])\s*")
CONTINUOUS = re.compile(r"^assign\s+(?P<target>.+?)\s*(?<![=!<>])=(?!=)\s*(?P<value>.+);$")
OPENS_BLOCK = re.compile(r"^(begin|end|else|fork|join|case\w*|unique|priority|for|foreach|while|repeat|do|assign)\b")


class SchemaError(Exception):
    pass


def condition_span(code):
    # the parentheses of the if condition, as indices into code
    match = CONDITION.match(code)
    if not match:
        raise SchemaError("new text is no longer an if")
    opening = match.end() - 1
    depth = 0
    for index in range(opening, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            return opening, index + 1
    raise SchemaError("unbalanced condition")


def selected(number):
    return f"({SELECTOR} == {number})"


def statement_parts(code):
    label = LABEL.match(code)
    head = label.group(0) if label else ""
    body = code[len(head) :]
    if not body.endswith(";") or OPENS_BLOCK.match(body):
        raise SchemaError("not one whole statement")
    return head, body


def schema_line(text, entries, next_code):
    # text is the original line and entries the (selector value, new text) pairs of its rows
    indent = text[: len(text) - len(text.lstrip())]
    old = text.strip()

    # A continuous assignment keeps its target and chooses between the new and old right-hand sides,
    # each in a size cast to the width of the target. A size cast evaluates its operand as an assignment
    # to that width would, sign included, and both arms then have that width, so neither value changes.
    if old.startswith("assign"):
        parts = [CONTINUOUS.match(code) for code in [old] + [new for _, new in entries]]
        if not all(parts) or len({part.group("target") for part in parts}) != 1:
            raise SchemaError("assignment target not found or changed")
        target = parts[0].group("target")
        arms = "".join(f"{selected(number)} ? $bits({target})'({part.group('value')}) : " for (number, _), part in zip(entries, parts[1:]))
        return f"{indent}assign {target} = {arms}$bits({target})'({parts[0].group('value')});"

    # A changed if condition becomes a choice between the reduction ORs of the new and old conditions.
    # The reduction is nonzero exactly when its operand is, which is all that an if tests, and its
    # operand is self-determined, so neither condition is widened or changes sign.
    if CONDITION.match(old):
        start, end = condition_span(old)
        spans = []
        for _, new in entries:
            new_start, new_end = condition_span(new)
            if new[:new_start] != old[:start] or new[new_end:] != old[end:]:
                break
            spans.append(new[new_start + 1 : new_end - 1])
        else:
            arms = "".join(f"{selected(number)} ? |({condition}) : " for (number, _), condition in zip(entries, spans))
            return f"{indent}{old[:start]}({arms}|({old[start + 1 : end - 1]})){old[end:]}"
        if re.match(r"else\b", next_code):
            raise SchemaError("the if of the line owns the else of the next line")

    # Any other line must be one whole statement, behind a case label if it has one. It becomes an if
    # on the selector whose branches hold the new and old statements as they are, so each keeps its
    # own widths and meaning.
    head, body = statement_parts(old)
    branches = []
    for number, new in entries:
        new_head, new_body = statement_parts(new)
        if new_head != head:
            raise SchemaError("case label changed")
        branches.append(f"if {selected(number)} begin {new_body} end else ")
    return f"{indent}{head}{''.join(branches)}begin {body} end"


def next_code_line(lines, number):
    for text in lines[number:]:
        code = re.sub(r"//.*", "", text).strip()
        if code:
            return code
    return ""


def selector_package():
    return "\n".join(
        [
            f"package {SELECTOR_PACKAGE};",
            "",
            "  // read once by the static initializer below, ahead of the first evaluation of the model",
            "  function automatic int read_selected();",
            "    int value;",
            '    if (!$value$plusargs("mutant=%d", value)) value = 0;',
            '    $display("mutant %0d selected", value);',
            "    return value;",
            "  endfunction",
            "",
            "  int selected = read_selected();",
            "",
            "endpackage",
            "",
        ]
    )


def unit_of(row):
    return row["file"].split("/")[1]


def seed_of(row):
    return row["test"].split()[1].split("=")[1]


def make_schema(unit, rows):
    # one copy of the repository with every row of the unit behind the selector
    copy = WORK / unit
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git", "obj_dir"))
    package = copy / "dv/mutants" / f"{SELECTOR_PACKAGE}.sv"
    package.parent.mkdir(parents=True, exist_ok=True)
    package.write_text(selector_package())
    listing = copy / "dv" / unit / "tb.f"
    listing.write_text(f"dv/mutants/{SELECTOR_PACKAGE}.sv\n" + listing.read_text())

    placed, fallback, dropped = {}, {}, {}
    by_file = {}
    for row in rows:
        by_file.setdefault(row["file"], []).append(row)
    for file, file_rows in by_file.items():
        path = copy / file
        if not path.exists():
            for row in file_rows:
                dropped[row["id"]] = "line gone, file removed"
            continue
        lines = path.read_text().split("\n")
        by_line = {}
        for row in file_rows:
            number = locate(lines, int(row["line"]), row["old"])
            if number is None:
                dropped[row["id"]] = "line gone"
            else:
                by_line.setdefault(number, []).append(row)
        for number, line_rows in by_line.items():
            entries = [(int(row["id"][1:]), row["new"]) for row in line_rows]
            try:
                lines[number - 1] = schema_line(lines[number - 1], entries, next_code_line(lines, number))
            except SchemaError as error:
                for row in line_rows:
                    fallback[row["id"]] = str(error)
                continue
            for (value, _), row in zip(entries, line_rows):
                if selected(value) not in lines[number - 1]:
                    raise SchemaError(f"{row['id']} is missing from its schema line")
                placed[row["id"]] = (value, file, number)
        path.write_text("\n".join(lines))
    return copy, placed, fallback, dropped


def build_schema(unit, copy):
    level = SCHEMA_OPT_UNITS.get(unit, SCHEMA_OPT)
    command = ["make", "--no-print-directory", "-C", str(copy), "COVERAGE=0", f"SIM_OPT={level}"]
    command.append(f"build/{unit}/build.status")
    environment = dict(os.environ, CCACHE_DIR=os.environ.get("CCACHE_DIR", str(ROOT / "build/ccache")))
    outcome = execute(command, RUN_TIMEOUT, copy / "build.log", environment=environment)
    status = copy / "build" / unit / "build.status"
    built = not outcome["expired"] and status.exists() and status.read_text().startswith("PASS")
    return built, outcome


def broken_lines(copy, unit, placed):
    # the schema lines that Verilator reports, so that only their rows leave the schema
    log = copy / "build" / unit / "build.log"
    text = log.read_text(errors="replace") if log.exists() else ""
    found = set()
    for file, number in re.findall(r"%Error[^:]*: ([^:\s]+\.sv):(\d+)", text):
        for key, (_, placed_file, placed_number) in placed.items():
            if file.endswith(placed_file) and int(number) == placed_number:
                found.add(key)
    return found


def judge_run(outcome, log, number):
    code = outcome["code"]
    if outcome["expired"]:
        return "not-a-kill", f"time-out after {SIM_WALL_TIMEOUT} s of wall time"
    if code in (-signal.SIGXCPU, 128 + signal.SIGXCPU) or (code in (-signal.SIGKILL, 128 + signal.SIGKILL) and outcome["cpu"] >= SIM_TIMEOUT):
        return "not-a-kill", f"time-out after {SIM_TIMEOUT} s of processor time"
    if code < 0 or code >= 128:
        return "not-a-kill", f"crash signal {-code if code < 0 else code - 128}"
    # the package prints the selector from its static initializer, which must come before any other output
    text = log.read_text(errors="replace")
    if text.split("\n", 1)[0] != f"mutant {number} selected":
        return "not-a-kill", "selector not read first"
    if code != 0:
        return "killed", first_report(log)
    if not re.search(r"^PASS", text, re.MULTILINE):
        return "killed", "exit without PASS"
    return "passed", ""


def run_selected(copy, unit, seed, number):
    # the same command line as the unit result rule of the Makefile, plus the selector
    log = copy / "build/results" / f"{unit}.{seed}.mutant{number}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    command = [str(copy / "build" / unit / "sim"), f"+seed={seed}", "+verilator+rand+reset+2", f"+mutant={number}"]
    outcome = execute(command, SIM_WALL_TIMEOUT, log, cwd=copy, cpu_limit=SIM_TIMEOUT)
    return judge_run(outcome, log, number), outcome


class Pool:
    # jobs worker threads that take the task of lowest rank first, where a task may queue more tasks
    def __init__(self, jobs):
        self.tasks = []
        self.count = 0
        self.open = 0
        self.lock = threading.Condition()
        self.workers = [threading.Thread(target=self.work, daemon=True) for _ in range(jobs)]

    def submit(self, rank, task, *arguments):
        with self.lock:
            heapq.heappush(self.tasks, (rank, self.count, task, arguments))
            self.count += 1
            self.open += 1
            self.lock.notify()

    def work(self):
        while True:
            with self.lock:
                while not self.tasks:
                    if self.open == 0:
                        return
                    self.lock.wait()
                _, _, task, arguments = heapq.heappop(self.tasks)
            try:
                task(*arguments)
            finally:
                with self.lock:
                    self.open -= 1
                    self.lock.notify_all()

    def run(self):
        for worker in self.workers:
            worker.start()
        for worker in self.workers:
            worker.join()


def run(ids, units, jobs, per_row):
    rows = read_table()
    if ids:
        # in the order given
        selected_rows = sorted((row for row in rows if row["id"] in ids), key=lambda row: ids.index(row["id"]))
        missing = set(ids) - {row["id"] for row in selected_rows}
        if missing:
            sys.exit(f"error: no rows {' '.join(sorted(missing))}")
    else:
        selected_rows = [row for row in rows if unit_of(row) in units]
        if not units:
            print("no unit is enabled for mutants")
        empty = [unit for unit in units if not any(unit_of(row) == unit for row in rows)]
        if empty:
            sys.exit(f"error: no rows drawn for {' '.join(empty)}")
    live = [row for row in selected_rows if row["status"] != "dropped"]
    start = time.monotonic()
    start_usage = resource.getrusage(resource.RUSAGE_CHILDREN)

    lock = threading.Lock()
    timing = {}
    decided = set()
    own_copies = []
    print(f"{'id':6} {'file':34} {'line':>5} {'class':8} {'test':20} status", flush=True)

    def finish(row, status, note, way):
        if not (status == "survived" and row["note"].startswith("waived")):
            origin = ORIGIN.match(row["note"])
            row["note"] = (origin.group(0) if origin else "") + note
        row["status"] = status
        record(row)
        decided.add(row["id"])
        shown = f"{status} ({row['note']})" if row["note"] else status
        with lock:
            print(f"{row['id']:6} {row['file']:34} {row['line']:>5} {row['class']:8} {row['test']:20} {shown}{way}", flush=True)

    def guarded(task):
        # a task that stops on an exception leaves its rows not run, never passed
        def wrapper(*arguments):
            try:
                task(*arguments)
            except Exception as error:
                for row in arguments[-1] if isinstance(arguments[-1], list) else [arguments[-1]]:
                    finish(row, "not-a-kill", f"script error {type(error).__name__}: {error}", "")
        return wrapper

    @guarded
    def own_copy(row):
        finish(row, *run_one(row), ", own copy")

    @guarded
    def prove_survivor(row):
        finish(row, *survivor(row), "")

    def fall_back(row, reason):
        with lock:
            own_copies.append(row["id"])
            print(f"{row['id']} runs in its own copy: {reason}", flush=True)
        pool.submit((3, 0), own_copy, row)

    @guarded
    def schema(unit, unit_rows):
        copy, placed, fallback, dropped = make_schema(unit, unit_rows)
        built, outcome = build_schema(unit, copy)
        if not built and placed:
            broken = broken_lines(copy, unit, placed)
            if broken:
                for row in unit_rows:
                    if row["id"] in broken:
                        fallback[row["id"]] = "its schema line does not build"
                copy, placed, fallback_again, dropped = make_schema(
                    unit, [row for row in unit_rows if row["id"] not in fallback]
                )
                fallback.update(fallback_again)
                built, again = build_schema(unit, copy)
                outcome = {key: outcome[key] + again[key] for key in ("wall", "cpu")}
        timing[unit] = {"build": outcome, "runs": [], "rows": len(placed) if built else 0}
        for row in unit_rows:
            if row["id"] in dropped:
                finish(row, "dropped", dropped[row["id"]], "")
            elif row["id"] in fallback:
                fall_back(row, fallback[row["id"]])
            elif not built:
                fall_back(row, f"the schema of {unit} does not build, see {(copy / 'build' / unit / 'build.log').relative_to(ROOT)}")
        if not built:
            return

        # the run with no row selected must pass before any verdict of its seed counts
        schema_rows = [row for row in unit_rows if row["id"] in placed]
        state = {"baseline": {}, "waiting": {}}
        for seed in sorted({seed_of(row) for row in schema_rows}):
            pool.submit((1, 0), guarded(baseline), unit, copy, seed, state, [row for row in schema_rows if seed_of(row) == seed])
        for row in schema_rows:
            expected = 1 if row["status"] in ("equivalent", "survived") else 3
            pool.submit((expected, 1), guarded(selected_run), unit, copy, state, row)

    def baseline(unit, copy, seed, state, seed_rows):
        (verdict, note), outcome = run_selected(copy, unit, seed, 0)
        with lock:
            timing[unit]["runs"].append(outcome)
            state["baseline"][seed] = "" if verdict == "passed" else f"{verdict}, {note}" if note else verdict
            waiting = [state["waiting"].pop(row["id"]) for row in seed_rows if row["id"] in state["waiting"]]
        if verdict != "passed":
            print(f"{unit} seed {seed} fails with no row selected ({note or verdict}), so its rows are not run", flush=True)
        for row, verdict_of_row in waiting:
            conclude(row, seed, state, verdict_of_row)

    def selected_run(unit, copy, state, row):
        number = int(row["id"][1:])
        verdict, outcome = run_selected(copy, unit, seed_of(row), number)
        with lock:
            timing[unit]["runs"].append(outcome)
            if seed_of(row) not in state["baseline"]:
                state["waiting"][row["id"]] = (row, verdict)
                return
        conclude(row, seed_of(row), state, verdict)

    def conclude(row, seed, state, verdict):
        failure = state["baseline"][seed]
        status, note = verdict
        if failure:
            finish(row, "not-a-kill", f"seed {seed} fails with no row selected", "")
        elif status == "passed":
            pool.submit((0, 0), prove_survivor, row)
        else:
            finish(row, status, note, "")

    pool = Pool(jobs)
    by_unit = {}
    for row in live:
        by_unit.setdefault(unit_of(row), []).append(row)
    for unit, unit_rows in by_unit.items():
        if per_row:
            for row in unit_rows:
                pool.submit((3, 0), own_copy, row)
            continue
        # units with rows expected to survive first, since their proofs are the longest tasks
        survivors = sum(row["status"] in ("equivalent", "survived") for row in unit_rows)
        pool.submit((2, -survivors, -len(unit_rows)), schema, unit, unit_rows)
    pool.run()
    for row in live:
        if row["id"] not in decided:
            finish(row, "not-a-kill", "no verdict", "")

    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    processor = usage.ru_utime + usage.ru_stime - start_usage.ru_utime - start_usage.ru_stime
    for unit in sorted(timing):
        build = timing[unit]["build"]
        runs = timing[unit]["runs"]
        print(
            f"{unit:4} {timing[unit]['rows']:3} rows in the schema, build {build['wall']:.0f} s "
            f"({build['cpu']:.0f} s of processor time), {len(runs)} runs {sum(run['cpu'] for run in runs):.0f} s "
            "of processor time"
        )
    if own_copies:
        print(f"{len(own_copies)} rows ran in their own copies: {' '.join(sorted(own_copies))}")
    print(f"{time.monotonic() - start:.0f} s, {processor:.0f} s of processor time")
    return summarize(selected_rows, len(ids) == 0 and set(units) >= {unit_of(row) for row in rows})


def summarize(selected_rows, whole):
    rows = read_table()
    chosen = {row["id"] for row in selected_rows}
    counted = [row for row in rows if row["id"] in chosen]
    waived = [row for row in rows if row["note"].startswith("waived")]
    dropped = [row for row in counted if row["status"] == "dropped"]
    live = [row for row in counted if row["status"] != "dropped"]
    killed = [row for row in live if row["status"] == "killed"]
    proved = [row for row in live if row["status"] == "equivalent"]
    excused = [row for row in live if row["status"] == "survived" and row["note"].startswith("waived")]
    survived = [row for row in live if row["status"] == "survived" and row not in excused]
    not_run = [row for row in live if row not in killed + proved + excused + survived]
    reasons = {}
    for row in not_run:
        reasons[row["note"] or row["status"]] = reasons.get(row["note"] or row["status"], 0) + 1
    detail = f" ({', '.join(f'{count} {reason}' for reason, count in reasons.items())})" if reasons else ""
    scope = "whole table" if whole else "rows run"
    print(
        f"mutants, {scope}: {len(counted)} drawn, {len(live)} live, {len(killed)} killed, "
        f"{len(proved)} proved equivalent, {len(excused)} waived, {len(survived)} survived, "
        f"{len(not_run)} not run{detail}, {len(dropped)} dropped"
    )
    failed = False
    if survived or not_run:
        print(f"error: neither killed, proved nor waived: {' '.join(row['id'] for row in survived + not_run)}")
        failed = True
    if len(waived) > MAX_WAIVED:
        print(f"error: {len(waived)} rows of the table are waived, at most {MAX_WAIVED} may be")
        failed = True
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description="one-line RTL faults run against the unit tests")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_command = commands.add_parser("draw")
    draw_command.add_argument("unit")
    draw_command.add_argument("count", type=int)
    commands.add_parser("prune")
    apply_command = commands.add_parser("apply")
    apply_command.add_argument("id")
    prove_command = commands.add_parser("prove")
    prove_command.add_argument("ids", nargs="*")
    prove_command.add_argument("--jobs", type=int, default=1)
    run_command = commands.add_parser("run")
    run_command.add_argument("ids", nargs="*")
    run_command.add_argument("--units", default="")
    run_command.add_argument("--jobs", type=int, default=1)
    run_command.add_argument("--per-row", action="store_true", help="build every row in its own copy")
    arguments = parser.parse_args()

    if arguments.command == "draw":
        draw(arguments.unit, arguments.count)
        return 0
    if arguments.command == "prune":
        prune()
        return 0
    if arguments.command == "apply":
        return apply(arguments.id)
    if arguments.command == "prove":
        return prove(arguments.ids, arguments.jobs)
    return run(arguments.ids, arguments.units.split(), arguments.jobs, arguments.per_row)


if __name__ == "__main__":
    sys.exit(main())
