#!/usr/bin/env python3

import argparse
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile
import time
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.csv")
OBJCACHE = os.path.join(ROOT, "dv", "mutants", "objcache.py")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "active"]

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"<=(?!\s*[^=]*;)", "<"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r">=", ">"),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![&|])!(?!=)", ""),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![&])&(?![&])", "|"),
]

# units, their files and the test that each unit's rows name
UNITS = {
    "ingress": (["rtl/eph_ingress.sv", "rtl/eph_ingress_lane.sv", "rtl/eph_ingress_fifo.sv"], "unit:merger"),
    "merger": (["rtl/eph_merger.sv", "rtl/eph_merge_node.sv"], "unit:merger"),
    "trace_buffer": (["rtl/eph_trace_buffer.sv", "rtl/eph_commit_tracker.sv"], "top:full_capture"),
    "axi_port": (["rtl/eph_axi_port.sv", "rtl/eph_axi_read.sv", "rtl/eph_axi_write.sv", "rtl/eph_axi_decode.sv"], "top:host_upload"),
    "queues": (["rtl/eph_write_queue.sv", "rtl/eph_read_queue.sv", "rtl/eph_queue_status.sv", "rtl/eph_age_matrix.sv", "rtl/eph_insert_row_hit.sv"], "top:random_traffic"),
    "scheduler": (["rtl/eph_scheduler.sv", "rtl/eph_sched_candidates.sv", "rtl/eph_sched_ready.sv", "rtl/eph_sched_oldest.sv", "rtl/eph_sched_pick.sv", "rtl/eph_sched_queue_pick.sv", "rtl/eph_sched_select.sv", "rtl/eph_sched_issue.sv", "rtl/eph_sched_mode.sv", "rtl/eph_bank_table.sv"], "unit:scheduler"),
    "timing_engine": (["rtl/eph_timing_engine.sv", "rtl/eph_slot_place.sv"], "unit:timing"),
    "refresh": (["rtl/eph_refresh.sv"], "unit:power"),
    "power": (["rtl/eph_power.sv"], "unit:power"),
    "addr_map": (["rtl/eph_addr_map.sv"], "top:random_traffic"),
    "counters": (["rtl/eph_counters.sv"], "top:pd_entry_exit"),
    "init_seq": (["rtl/eph_init_seq.sv", "rtl/eph_phy_update.sv"], "top:full_capture"),
    "data_path": (["rtl/eph_data_path.sv", "rtl/eph_write_data_path.sv", "rtl/eph_read_data_path.sv"], "top:random_traffic"),
    "regs": (["rtl/eph_regs.sv", "rtl/eph_settings.sv"], "top:apb_errors"),
    "scrub": (["rtl/eph_scrub.sv"], "unit:scrub"),
    "fill": (["rtl/eph_fill.sv"], "unit:scrub"),
    "merge_buffer": (["rtl/eph_merge_buffer.sv"], "unit:write-data"),
    "rmw_track": (["rtl/eph_rmw_track.sv"], "ecc:ecc_rmw_outcomes"),
    "read_ecc_event": (["rtl/eph_read_ecc_event.sv"], "ecc:ecc_host_corrected"),
    "ecc_regs": (["rtl/eph_ecc_regs.sv"], "ecc:ecc_registers"),
    "ecc_codec": (["rtl/eph_ecc_encode.sv", "rtl/eph_ecc_decode.sv", "rtl/eph_ecc_pkg.sv"], "unit:ecc"),
    "sched_batch": (["rtl/eph_sched_batch.sv"], "unit:scheduler-ecc"),
}

# the file lists that a row is elaborated with, as make lint takes them
BUILDS = ["rtl/eph_dmc.f", "rtl/eph_dmc_ecc.f"]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|pending|urgent|hit|full|empty|done|busy)\b")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|input|output|logic|typedef|assert|assume|cover|eph_\w+\s*:)")


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, newline="") as handle:
        return list(csv.DictReader(row for row in handle if not row.startswith("#")))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        handle.write("# deliberate test bugs: each row is applied to a copy of rtl/, never to the product\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def mutate(text):
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, text.split("//")[0])
        if match:
            return text[: match.start()] + replacement + text[match.end():]
    return None


def in_assertion_block(lines, index):
    depth = 0
    for line in lines[: index + 1]:
        if "`ifndef SYNTHESIS" in line:
            depth += 1
        elif "`endif" in line and depth:
            depth -= 1
    return depth > 0


def draw(count, seed, units, control_count=None):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    candidates = []
    for unit, (files, test) in UNITS.items():
        if units and unit not in units:
            continue
        for path in files:
            full = os.path.join(ROOT, path)
            if not os.path.exists(full):
                continue
            lines = open(full).read().split("\n")
            for index, text in enumerate(lines):
                if SKIP.match(text) or in_assertion_block(lines, index) or (path, str(index + 1)) in taken:
                    continue
                new = mutate(text)
                if new is None or new == text:
                    continue
                kind = "control" if CONTROL.search(text) else "data"
                candidates.append("\t".join([unit, path, str(index + 1), kind]))
    listing = "\n".join(candidates) + "\n"
    # Rows 61 and below were drawn from the text of the seed repeated, on which shuf took
    # neighbouring lines together, so the source is now a hash stream of the seed.
    with tempfile.NamedTemporaryFile() as source:
        for block in range(2048):
            source.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
        source.flush()
        shuffled = subprocess.run(["shuf", f"--random-source={source.name}"], input=listing,
                                  capture_output=True, text=True, check=True).stdout.split("\n")
    control = [line for line in shuffled if line.endswith("\tcontrol")]
    data = [line for line in shuffled if line.endswith("\tdata")]
    if control_count is None:
        control_count = (count + 1) // 2
    picked = control[:control_count] + data[: count - control_count]
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    for line in picked:
        unit, path, number, kind = line.split("\t")
        text = open(os.path.join(ROOT, path)).read().split("\n")[int(number) - 1]
        rows.append({"id": str(next_id), "unit": unit, "file": path, "line": number, "kind": kind,
                     "old": text.strip(), "new": mutate(text).strip(), "test": UNITS[unit][1], "active": "yes"})
        next_id += 1
    write_table(rows)
    print(f"drew {len(picked)} rows into {TABLE}")


def extract(copy_root, revision):
    # a copy is the revision committed when the run began, so edits in progress never reach a mutant
    archive = subprocess.run(["git", "-C", ROOT, "archive", revision], capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", copy_root], input=archive, check=True)


def git(*arguments):
    return subprocess.run(["git", "-C", ROOT, *arguments], capture_output=True, text=True, check=True).stdout


def carried_line(row, revision):
    # The recorded line is followed through the file's changes since the row entered the table,
    # because a line moved by 30 lines can pass a line of the same text that is nearer.
    line = int(row["line"])
    if git("rev-parse", "--is-shallow-repository").strip() == "true":
        raise SystemExit("mutants: a shallow clone holds no history to follow the rows' lines through")
    added = git("log", "--reverse", "--format=%H", "-G", f"^{row['id']},{row['unit']},", "--", TABLE).split()
    if not added:
        return line
    try:
        drawn = git("show", f"{added[0]}:{row['file']}").split("\n")
    except subprocess.CalledProcessError:
        return line
    if len(drawn) < line or drawn[line - 1].strip() != row["old"]:
        return line
    shift = 0
    for hunk in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", git(
            "diff", "-U0", "--no-renames", added[0], revision, "--", row["file"]), re.M):
        old_start, old_count = int(hunk.group(1)), int(hunk.group(2) or 1)
        new_start, new_count = int(hunk.group(3)), int(hunk.group(4) or 1)
        if old_count and old_start <= line < old_start + old_count:
            return new_start + min(line - old_start, max(new_count - 1, 0))
        # a count of zero gives the line before the hunk as its start
        old_end = old_start + old_count if old_count else old_start + 1
        new_end = new_start + new_count if new_count else new_start + 1
        if old_end > line:
            break
        shift = new_end - old_end
    return line + shift


def locate(row, lines, wanted=None):
    # the row's text nearest its line, since the files keep changing under the table
    wanted = (int(row["line"]) if wanted is None else wanted) - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda candidate: abs(candidate - wanted))


def mutated_lines(row, lines, index):
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    return lines[:index] + [indent + row["new"]] + lines[index + 1:]


def apply(row, copy_root, revision="HEAD"):
    extract(copy_root, revision)
    if row is None:
        return True
    path = os.path.join(copy_root, row["file"])
    lines = open(path).read().split("\n")
    index = locate(row, lines, carried_line(row, revision))
    if index is None:
        return False
    open(path, "w").write("\n".join(mutated_lines(row, lines, index)))
    return True


def make_variable(copy_root, name, jobs):
    query = ["make", "-s", "--no-print-directory", "-C", copy_root, f"JOBS={jobs}", "--eval",
             f"mutant-flags: ; $(info $({name}))", "mutant-flags"]
    return subprocess.run(query, capture_output=True, text=True, check=True).stdout.strip()


EQUIVALENCE = """[gold]
read_slang -DSYNTHESIS {others} {gold} --top {top}
prep -top {top}

[gate]
read_slang -DSYNTHESIS {others} {gate} --top {top}
prep -top {top}

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
"""


def proof_settings(row_id):
    path = os.path.join(ROOT, "dv", "mutants", "eqy", f"{row_id}.eqy")
    return open(path).read() if os.path.exists(path) else ""


def prove_equivalent(copy_root, path, timeout, revision, row_id, jobs):
    # the row's file against the committed one; the sat strategy passed a plainly different
    # clear branch on these asynchronous-reset registers, so the partitions go to sby
    folder = os.path.join(copy_root, "build", "eqy")
    os.makedirs(folder, exist_ok=True)
    gold = os.path.join(folder, "gold_" + os.path.basename(path))
    with open(gold, "w") as handle:
        handle.write(subprocess.run(["git", "-C", ROOT, "show", f"{revision}:{path}"], capture_output=True,
                                    text=True, check=True).stdout)
    top = os.path.splitext(os.path.basename(path))[0]
    others = [os.path.join(copy_root, line.strip()) for line in open(os.path.join(copy_root, "rtl", "eph_dmc.f"))
              if line.strip() and line.strip() != path and not line.startswith(("+", "-", "#", "//"))]
    job = EQUIVALENCE.format(others=" ".join(others), gold=gold, gate=os.path.join(copy_root, path), top=top)

    # a row's own sections (dv/mutants/eqy/ID.eqy) are added, its gold and gate lines follow the
    # template's, its strategy replaces the template's, and its parameters (NAME=VALUE lines) are
    # given to both reads
    settings = proof_settings(row_id)
    if settings:
        extra = re.split(r"^(\[[^\]]+\])\s*$", settings, flags=re.M)
        sections = dict(zip(extra[1::2], extra[2::2]))
        overrides = [line.strip() for line in sections.pop("[parameters]", "").split("\n")
                     if line.strip() and not line.lstrip().startswith("#")]
        if overrides:
            job = job.replace(f" --top {top}\n", "".join(f" -G {value}" for value in overrides) + f" --top {top}\n")
        if any(name.startswith("[strategy") for name in sections):
            job = job[:job.index("[strategy")]
        for name in ("[gold]", "[gate]"):
            if name in sections:
                script = sections.pop(name).strip()
                job = re.sub(rf"^(\[{name[1:-1]}\]\n(?:.+\n)*)", lambda match: match.group(1) + script + "\n", job,
                             flags=re.M)
        job += "".join(f"\n{name}\n{body.strip()}\n" for name, body in sections.items())
    with open(os.path.join(folder, "row.eqy"), "w") as handle:
        handle.write(job)
    log = open(os.path.join(copy_root, "mutant.log"), "w")
    try:
        result = subprocess.run(["eqy", "-f", "-j", str(jobs), "row.eqy", "-d", "run"], cwd=folder, stdout=log,
                                stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "time-out"
    return "passed" if result.returncode == 0 else "failed"


def build_and_test(copy_root, test, jobs, cache, timeout, revision, row_id=None):
    kind, name = test.split(":")

    # a row builds only if the design elaborates as make lint takes it, which refuses some constant
    # indices out of range that the simulator lets through
    passed, elaboration = elaborates(copy_root)
    if not passed:
        open(os.path.join(copy_root, "mutant.log"), "w").write(elaboration)
        return "build error"
    if kind == "eqy":
        return prove_equivalent(copy_root, name, timeout, revision, row_id, jobs)
    make = ["make", "-s", "-C", copy_root, f"JOBS={jobs}"]
    # one C++ file per Verilator output file, so a cached object stands for exactly one of them, and
    # the unit testbenches at -O0 as well
    for variable in ("VFLAGS", "UNIT_VFLAGS"):
        make.append(f"{variable}={make_variable(copy_root, variable, jobs)} --output-groups 0 -CFLAGS -O0")
    environment = dict(os.environ, OBJCACHE=f"{sys.executable} {OBJCACHE}", EPH_OBJCACHE_DIR=cache)
    log = open(os.path.join(copy_root, "mutant.log"), "w")

    if kind == "unit":
        build, check = make + [f"unit-{name}"], make + ["-o", f"unit-{name}", f"test-unit-{name}"]
    elif kind == "ecc":
        build = make + ["sim-one", f"TEST={name}", "ONE_RTL_F=rtl/eph_dmc_ecc.f"]
        check = make + ["test-one", f"TEST={name}", "ONE_LIST=dv/tests/ecc_tests.txt"]
    else:
        build, check = make + ["sim-one", f"TEST={name}"], make + ["test-one", f"TEST={name}"]

    try:
        built = subprocess.run(build, stdout=log, stderr=subprocess.STDOUT, env=environment, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "build time-out"
    if built.returncode != 0:
        return "build error"
    try:
        result = subprocess.run(check, stdout=log, stderr=subprocess.STDOUT, env=environment,
                                timeout=timeout)
    except subprocess.TimeoutExpired:
        return "time-out"
    return "passed" if result.returncode == 0 else "failed"


def prune(copy_root):
    # only the logs are kept, since every copy's objects are hundreds of megabytes
    for folder, names, _ in os.walk(os.path.join(copy_root, "build")):
        for name in names:
            if name.startswith("obj") or name.endswith("_obj"):
                shutil.rmtree(os.path.join(folder, name), ignore_errors=True)


def run_copy(name, row, test, build, jobs, timeout, revision, settings=None):
    copy_root = os.path.join(build, name)
    shutil.rmtree(copy_root, ignore_errors=True)
    os.makedirs(copy_root)
    start = time.time()
    if not apply(row, copy_root, revision):
        return f"its text is gone from {row['file']}", 0.0
    outcome = build_and_test(copy_root, test, jobs, os.path.join(build, "objcache"), timeout, revision,
                             row["id"] if row else settings)
    prune(copy_root)
    return outcome, time.time() - start


SELECTION = """
package eph_mutant_pkg;
  function automatic int unsigned chosen();
    int unsigned value = 0;
    void'($value$plusargs("mutant=%d", value));
    if (value != 0) $display("mutant %0d selected", value);
    return value;
  endfunction
  int unsigned row = chosen();
endpackage
"""


def blanked(text):
    # comments and strings turned to spaces, so their brackets are not counted
    return re.sub(r'//[^\n]*|/\*.*?\*/|"[^"\n]*"', lambda match: re.sub(r"[^\n]", " ", match.group(0)),
                  text, flags=re.S)


def has_top_level(content, marks):
    depth = 0
    for char in content:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char in marks:
            return True
    return False


def matching_close(code, opening):
    depth = 0
    for index in range(opening, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def expression_around(code, low, high):
    # innermost parenthesized expression around the change, searched within its statement
    position = low
    while True:
        depth = 0
        opening = None
        for index in range(position - 1, -1, -1):
            char = code[index]
            if char == ")":
                depth += 1
            elif char == "(" and depth:
                depth -= 1
            elif char == "(":
                opening = index
                break
            elif char == ";" and depth == 0:
                break
        if opening is None:
            break
        closing = matching_close(code, opening)
        if closing is None:
            break
        content = code[opening + 1:closing]
        if (closing >= high and not has_top_level(content, ",;") and not code[:opening].rstrip().endswith("#")
                and not content.lstrip().startswith(".")):
            return opening + 1, closing
        position = opening

    # otherwise the right side of a one-line assignment
    line_start = code.rfind("\n", 0, low) + 1
    line_end = code.find("\n", low)
    line = code[line_start:line_end if line_end >= 0 else len(code)]
    match = re.match(r"(\s*(?:assign\s+)?[\w.\[\]:' +-]+?\s*<?=\s*)(.+?)\s*;\s*$", line)
    if match and line_start + match.end(1) <= low and high <= line_start + match.end(2):
        return line_start + match.start(2), line_start + match.end(2)
    return None


def selection(row, text, lines, index):
    # the span to wrap and its text, or None where the line's form cannot be wrapped
    old, new = row["old"], row["new"]
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while suffix < min(len(old), len(new)) - prefix and old[-1 - suffix] == new[-1 - suffix]:
        suffix += 1
    start = sum(len(line) + 1 for line in lines[:index]) + len(lines[index]) - len(lines[index].lstrip())
    low, high = start + prefix, start + len(old) - suffix
    span = expression_around(blanked(text), low, high)
    if span is None:
        return None
    first, last = span
    changed = text[first:low] + new[prefix:len(new) - suffix] + text[high:last]
    return first, last, f"(eph_mutant_pkg::row == {row['id']}) ? ({changed}) : ({text[first:last]})"


def carrying_copy(rows, copy_root, located):
    # one copy with every row that can be wrapped, each selected by +mutant=ID; a row whose span
    # meets another row's is left for a copy of its own
    carried = []
    by_file = {}
    for row in rows:
        by_file.setdefault(row["file"], []).append(row)
    for path, file_rows in by_file.items():
        full = os.path.join(copy_root, path)
        text = open(full).read()
        lines = text.split("\n")
        spans = []
        for row in file_rows:
            span = selection(row, text, lines, located[row["id"]])
            if span and not any(span[0] < other[1] and other[0] < span[1] for other in spans):
                spans.append(span)
                carried.append(row["id"])
        for first, last, replacement in sorted(spans, reverse=True):
            text = text[:first] + replacement + text[last:]
        open(full, "w").write(text)
    add_selection(copy_root)
    return carried


def add_selection(copy_root):
    # The selection package goes ahead of the RTL of every file list in the copy that names a
    # package, because the ECC codec's testbench reads the ECC package alone and the others read
    # the main one.
    with open(os.path.join(copy_root, "rtl", "eph_mutant_pkg.sv"), "w") as handle:
        handle.write(SELECTION.lstrip())
    packages = ("rtl/eph_pkg.sv", "rtl/eph_ecc_pkg.sv")
    for folder, _, names in os.walk(copy_root):
        for name in names:
            if not name.endswith(".f"):
                continue
            path = os.path.join(folder, name)
            lines = open(path).read().split("\n")
            if not any(line.strip() in packages for line in lines):
                continue
            first = next(index for index, line in enumerate(lines) if line.strip().startswith("rtl/"))
            lines.insert(first, "rtl/eph_mutant_pkg.sv")
            open(path, "w").write("\n".join(lines))


def elaborates(copy_root):
    log = ""
    for file_list in BUILDS:
        result = subprocess.run(["slang", "--quiet", "-f", file_list, "--top", "eph_dmc"], cwd=copy_root,
                                capture_output=True, text=True)
        log += result.stdout + result.stderr
        if result.returncode != 0:
            return False, log
    return True, log


def row_elaborates(row, base, folder, index):
    # a carried row builds if the design elaborates with the row alone, as make lint takes it
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(os.path.join(base, "rtl"), os.path.join(folder, "rtl"))
    path = os.path.join(folder, row["file"])
    lines = open(path).read().split("\n")
    open(path, "w").write("\n".join(mutated_lines(row, lines, index)))
    passed, log = elaborates(folder)
    open(os.path.join(folder, "elaboration.log"), "w").write(log)
    return passed


def timed(command, log_path, timeout):
    with open(log_path, "a") as log:
        try:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return None
    return result.returncode == 0


def testbench(test):
    # every top-level test of a build runs on one testbench
    return test if test.startswith("unit:") else test.split(":")[0]


def unit_folder(name):
    return name.replace("-", "_")


def build_carrying(copy_root, bench, jobs, timeout):
    # The unit testbenches build side by side, each running its own compile jobs, so each gets a
    # quarter of the cores. The top-level builds take theirs from the calling make's job slots.
    unit = bench.startswith("unit:")
    make = ["make", "-s", "-C", copy_root, f"BUILD={copy_root}/build", f"JOBS={max(1, jobs // 4) if unit else jobs}"]
    if unit:
        target = ["unit-" + bench.split(":")[1]]
    else:
        target = ["sim-build-ecc" if bench == "ecc" else "sim-build", "COVFLAGS="]
    built = timed(make + target, os.path.join(copy_root, f"build-{bench.replace(':', '-')}.log"), timeout)
    return {True: "built", False: "build error", None: "build time-out"}[built]


def run_carried(copy_root, test, number, folder, timeout):
    kind, name = test.split(":")
    shutil.rmtree(folder, ignore_errors=True)
    make = ["make", "-s", "-C", copy_root, f"BUILD={folder}", f"RUN_ARGS=+mutant={number}"]
    if kind == "unit":
        # the row's own folder holds links to the carrying build's executables, so its logs are its own
        built = os.path.join(copy_root, "build", "unit", unit_folder(name))
        os.makedirs(os.path.join(folder, "unit", unit_folder(name)))
        for entry in os.listdir(built):
            source = os.path.join(built, entry)
            if os.path.isfile(source) and os.access(source, os.X_OK):
                os.symlink(source, os.path.join(folder, "unit", unit_folder(name), entry))
        command = make + ["-o", f"unit-{name}", f"test-unit-{name}"]
    elif kind == "ecc":
        command = make + ["test-one", f"TEST={name}", f"ONE_SIM={copy_root}/build/sim_ecc/Veph_tb",
                          "ONE_LIST=dv/tests/ecc_tests.txt"]
    else:
        command = make + ["test-one", f"TEST={name}", f"ONE_SIM={copy_root}/build/sim/Veph_tb"]
    start = time.time()
    os.makedirs(folder, exist_ok=True)
    result = timed(command, os.path.join(folder, "mutant.log"), timeout)
    elapsed = time.time() - start
    if number and not selected(folder, number):
        return "the row was not selected in every run", elapsed
    return {True: "passed", False: "failed", None: "time-out"}[result], elapsed


def selected(folder, number):
    # every simulation log of the row must show its selection, or the plusarg never reached it
    logs = [os.path.join(place, name) for place, _, names in os.walk(folder) for name in names
            if name.endswith(".log") and name != "mutant.log"]
    return bool(logs) and all(f"mutant {number} selected" in open(log, errors="replace").read() for log in logs)


WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.txt")
MAX_WAIVED = 2


def read_waivers():
    waived = {}
    if os.path.exists(WAIVERS):
        for line in open(WAIVERS):
            if line.strip() and not line.startswith("#"):
                number, reason = line.split(None, 1)
                waived[number] = reason.strip()
    if len(waived) > MAX_WAIVED:
        raise SystemExit(f"mutants: {len(waived)} waivers, at most {MAX_WAIVED} are allowed")
    return waived


def verdict(outcome, waived, proof):
    if outcome == "failed" and not proof:
        return "killed"
    if outcome == "passed" and proof:
        return "equivalent"
    if outcome in ("passed", "failed"):
        return "waived" if waived else "SURVIVED"
    return f"NOT RUN ({outcome})"


def run(build, only, timeout, jobs, parallel, units, separate):
    waived = read_waivers()
    rows = [row for row in read_table() if row["active"] == "yes" and (not only or row["id"] in only)
            and (not units or row["unit"] in units)]
    if not rows:
        print("mutants: no active rows")
        return 1
    shutil.rmtree(build, ignore_errors=True)
    os.makedirs(build)
    began = time.time()
    revision = subprocess.run(["git", "-C", ROOT, "rev-parse", "HEAD"], capture_output=True, text=True,
                              check=True).stdout.strip()

    # each row's line, found by its text in the committed revision
    base = os.path.join(build, "base")
    os.makedirs(base)
    extract(base, revision)
    located = {}
    results = {}
    for row in rows:
        index = locate(row, open(os.path.join(base, row["file"])).read().split("\n"), carried_line(row, revision))
        if index is None:
            results[row["id"]] = (f"its text is gone from {row['file']}", 0.0)
        else:
            located[row["id"]] = index

    # rows checked by a proof, and with --separate every row, run in copies of their own; the
    # others share the carrying copy
    own = [row for row in rows if row["id"] in located and (separate or row["test"].startswith("eqy:"))]
    shared = [row for row in rows if row["id"] in located and row not in own]
    carry = os.path.join(build, "carry")
    os.makedirs(carry)
    extract(carry, revision)
    carried = set(carrying_copy(shared, carry, located)) if shared else set()
    own += [row for row in shared if row["id"] not in carried]
    shared = [row for row in shared if row["id"] in carried]
    if shared:
        passed, log = elaborates(carry)
        if not passed:
            open(os.path.join(build, "carry-elaboration.log"), "w").write(log)
            for row in shared:
                results[row["id"]] = ("the carrying copy does not elaborate", 0.0)
            shared = []

    # A proof of a large unit runs one small job for each of its partitions, so it takes half of the
    # run's jobs even where the pool's share would be one.
    def share(test):
        return max(1, jobs // 2) if test.startswith("eqy:") else max(1, jobs // parallel)

    with ThreadPoolExecutor(max_workers=parallel) as pool:
        pending = {}

        def submit(action, *arguments, tag):
            pending[pool.submit(action, *arguments)] = tag

        # the builds and proofs go first, since the pool starts its work in order and they take longest
        benches = {testbench(row["test"]) for row in shared}
        for bench in sorted(benches, key=lambda bench: (bench.startswith("unit:"), bench)):
            submit(build_carrying, carry, bench, jobs, 3 * timeout, tag=("built", bench))
        # a proof's reference takes the row's settings, once for each distinct text of them
        first = {}
        own_key = {}
        for row in own:
            text = proof_settings(row["id"]) if row["test"].startswith("eqy:") else ""
            number = first.setdefault((row["test"], text), row["id"])
            own_key[row["id"]] = f"{row['test']}+{number}" if text else row["test"]
        for (test, text), number in sorted(first.items()):
            key = f"{test}+{number}" if text else test
            submit(run_copy, "reference-" + re.sub(r"\W", "-", key), None, test, build, share(test), timeout,
                   revision, number if text else None, tag=("own reference", key))
        for row in shared:
            submit(row_elaborates, row, base, os.path.join(build, "elaborate", row["id"]), located[row["id"]],
                   tag=("elaborated", row))

        elaborated = {}
        built = {}
        reference = {}
        waiting = []
        while pending:
            done, _ = wait(pending, return_when=FIRST_COMPLETED)
            for future in done:
                kind, subject = pending.pop(future)
                if kind == "elaborated":
                    elaborated[subject["id"]] = future.result()
                    if not elaborated[subject["id"]]:
                        results[subject["id"]] = ("build error", 0.0)
                elif kind == "built":
                    built[subject] = future.result()
                    print(f"carrying copy {subject:<30} {time.time() - began:5.0f}s  {built[subject]}", flush=True)
                    for test in sorted({row["test"] for row in shared if testbench(row["test"]) == subject}):
                        if built[subject] == "built":
                            submit(run_carried, carry, test, 0, os.path.join(build, "rows",
                                   "reference-" + re.sub(r"\W", "-", test)), timeout, tag=("reference", test))
                        else:
                            for row in shared:
                                if row["test"] == test:
                                    results[row["id"]] = (f"{built[subject]} of the carrying copy", 0.0)
                elif kind in ("reference", "own reference"):
                    reference[subject] = future.result()
                    print(f"reference {subject:<34} {reference[subject][1]:5.0f}s  {reference[subject][0]}",
                          flush=True)
                    if reference[subject][0] == "passed":
                        if kind == "reference":
                            waiting += [row for row in shared if row["test"] == subject]
                        else:
                            waiting += [row for row in own if own_key[row["id"]] == subject]
                else:
                    results[subject["id"]] = future.result()

            # a carried row runs once the test passed unchanged and the row elaborated alone
            for row in list(waiting):
                if row in own:
                    waiting.remove(row)
                    submit(run_copy, f"m{row['id']}", row, row["test"], build, share(row["test"]), timeout,
                           revision, tag=("row", row))
                elif row["id"] in elaborated:
                    waiting.remove(row)
                    if elaborated[row["id"]]:
                        submit(run_carried, carry, row["test"], row["id"], os.path.join(build, "rows", row["id"]),
                               timeout, tag=("row", row))
    prune(carry)

    counts = {}
    gone = []
    with open(os.path.join(build, "results.csv"), "w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["id", "unit", "test", "line", "copy", "seconds", "result"])
        for row in rows:
            outcome, elapsed = results.get(row["id"], ("its test fails on the unchanged tree", 0.0))
            result = verdict(outcome, row["id"] in waived, row["test"].startswith("eqy:"))
            counts[result] = counts.get(result, 0) + 1
            line = str(located[row["id"]] + 1) if row["id"] in located else "gone"
            copy = "carried" if row in shared else "own" if row["id"] in located else "none"
            if line == "gone":
                gone.append(row["id"])
            writer.writerow([row["id"], row["unit"], row["test"], line, copy, f"{elapsed:.0f}", result])
            note = f"  ({waived[row['id']]})" if result == "waived" else ""
            print(f"mutant {row['id']:>3} {row['unit']:<14} {row['test']:<24} line {line:>4} {copy:<7} "
                  f"{elapsed:5.0f}s  {result}{note}")
    unused = [number for number in waived if results.get(number, ("", 0))[0] == "failed"]
    summary = ", ".join(f"{count} {result}" for result, count in sorted(counts.items()))
    print(f"mutants: {len(rows)} rows in {time.time() - began:.0f}s: {summary}")
    for number in gone:
        row = next(row for row in rows if row["id"] == number)
        print(f"mutants: row {number}: the text '{row['old']}' is no longer in {row['file']}, so the row "
              "leaves the table (active no) in a commit of its own")
    if unused:
        print(f"mutants: waived rows now killed, drop their waivers: {' '.join(unused)}")
    return 0 if set(counts) <= {"killed", "equivalent", "waived"} else 1


def main():
    parser = argparse.ArgumentParser(description="one-line RTL faults, each run against its named test")
    sub = parser.add_subparsers(dest="verb", required=True)
    draw_parser = sub.add_parser("draw", help="append rows on lines drawn with shuf")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--units", nargs="*")
    draw_parser.add_argument("--control", type=int, help="rows from control lines, half by default")
    run_parser = sub.add_parser("run", help="run every active row against its test")
    run_parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    run_parser.add_argument("--only", nargs="*")
    run_parser.add_argument("--units", nargs="*")
    run_parser.add_argument("--timeout", type=int, default=900, help="seconds for a test, three times that for a build")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2, help="cores in all")
    run_parser.add_argument("--parallel", type=int, help="runs in flight, as many as the cores by default")
    run_parser.add_argument("--separate", action="store_true", help="every row in a copy of its own")
    args = parser.parse_args()
    if args.verb == "draw":
        draw(args.count, args.seed, args.units, args.control)
        return 0
    parallel = args.parallel or args.jobs
    return run(os.path.abspath(args.build), args.only, args.timeout, args.jobs, parallel, args.units, args.separate)


if __name__ == "__main__":
    sys.exit(main())
