#!/usr/bin/env python3

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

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
}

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
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True).stdout
    with open("/tmp/eph_mutant_seed", "wb") as handle:
        handle.write(source)
    shuffled = subprocess.run(["shuf", "--random-source=/tmp/eph_mutant_seed"], input=listing,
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


def apply(row, copy_root, revision="HEAD"):
    # the copy is the revision committed when the run began, so edits in progress never reach a mutant
    archive = subprocess.run(["git", "-C", ROOT, "archive", revision], capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", copy_root], input=archive, check=True)
    if row is None:
        return True
    path = os.path.join(copy_root, row["file"])
    lines = open(path).read().split("\n")
    wanted = int(row["line"]) - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return False
    index = min(matches, key=lambda candidate: abs(candidate - wanted))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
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


def prove_equivalent(copy_root, path, timeout, revision, row_id):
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

    # a row's own sections (dv/mutants/eqy/ID.eqy) are added, and its strategy replaces the template's
    settings = os.path.join(ROOT, "dv", "mutants", "eqy", f"{row_id}.eqy")
    if os.path.exists(settings):
        extra = open(settings).read()
        if "[strategy" in extra:
            job = job[:job.index("[strategy")]
        job += "\n" + extra
    with open(os.path.join(folder, "row.eqy"), "w") as handle:
        handle.write(job)
    log = open(os.path.join(copy_root, "mutant.log"), "w")
    try:
        result = subprocess.run(["eqy", "-f", "row.eqy", "-d", "run"], cwd=folder, stdout=log,
                                stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "time-out"
    return "passed" if result.returncode == 0 else "failed"


def build_and_test(copy_root, test, jobs, cache, timeout, revision, row_id=None):
    kind, name = test.split(":")

    # a row builds only if the design elaborates as make lint takes it, which refuses some constant
    # indices out of range that the simulator lets through
    elaborated = subprocess.run(["slang", "--quiet", "-f", "rtl/eph_dmc.f", "--top", "eph_dmc"], cwd=copy_root,
                                capture_output=True, text=True)
    if elaborated.returncode != 0:
        open(os.path.join(copy_root, "mutant.log"), "w").write(elaborated.stdout + elaborated.stderr)
        return "build error"
    if kind == "eqy":
        return prove_equivalent(copy_root, name, timeout, revision, row_id)
    make = ["make", "-s", "-C", copy_root, f"JOBS={jobs}"]
    # one C++ file per Verilator output file, so a cached object stands for exactly one of them, and
    # the unit testbenches at -O0 as well
    for variable in ("VFLAGS", "UNIT_VFLAGS"):
        make.append(f"{variable}={make_variable(copy_root, variable, jobs)} --output-groups 0 -CFLAGS -O0")
    environment = dict(os.environ, OBJCACHE=f"{sys.executable} {OBJCACHE}", EPH_OBJCACHE_DIR=cache)
    log = open(os.path.join(copy_root, "mutant.log"), "w")

    if kind == "unit":
        build, check = make + [f"unit-{name}"], make + ["-o", f"unit-{name}", f"test-unit-{name}"]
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


def run_copy(name, row, test, build, jobs, timeout, revision):
    copy_root = os.path.join(build, name)
    shutil.rmtree(copy_root, ignore_errors=True)
    os.makedirs(copy_root)
    start = time.time()
    if not apply(row, copy_root, revision):
        return "line is gone", 0.0
    outcome = build_and_test(copy_root, test, jobs, os.path.join(build, "objcache"), timeout, revision,
                             row["id"] if row else None)
    prune(copy_root)
    return outcome, time.time() - start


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


def run(build, only, timeout, jobs, parallel, units):
    waived = read_waivers()
    rows = [row for row in read_table() if row["active"] == "yes" and (not only or row["id"] in only)
            and (not units or row["unit"] in units)]
    if not rows:
        print("mutants: no active rows")
        return 1
    os.makedirs(build, exist_ok=True)
    began = time.time()
    revision = subprocess.run(["git", "-C", ROOT, "rev-parse", "HEAD"], capture_output=True, text=True,
                              check=True).stdout.strip()
    row_jobs = max(1, jobs // parallel)

    # each named test runs first on the unchanged tree and must pass there; its rows follow, and share
    # the objects that its build left in the cache
    tests = sorted({row["test"] for row in rows})
    reference = {}
    results = {}
    with ThreadPoolExecutor(max_workers=parallel) as pool:
        pending = {pool.submit(run_copy, "reference-" + re.sub(r"\W", "-", test), None, test, build, row_jobs,
                               timeout, revision): test for test in tests}
        for future in as_completed(pending):
            test = pending[future]
            reference[test] = future.result()
            print(f"reference {test:<34} {reference[test][1]:5.0f}s  {reference[test][0]}", flush=True)
            if reference[test][0] == "passed":
                for row in rows:
                    if row["test"] == test:
                        results[row["id"]] = pool.submit(run_copy, f"m{row['id']}", row, test, build, row_jobs,
                                                         timeout, revision)
        results = {number: future.result() for number, future in results.items()}

    counts = {}
    with open(os.path.join(build, "results.csv"), "w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["id", "unit", "test", "seconds", "result"])
        for row in rows:
            outcome, elapsed = results.get(row["id"], ("its test fails on the unchanged tree", 0.0))
            result = verdict(outcome, row["id"] in waived, row["test"].startswith("eqy:"))
            counts[result] = counts.get(result, 0) + 1
            writer.writerow([row["id"], row["unit"], row["test"], f"{elapsed:.0f}", result])
            note = f"  ({waived[row['id']]})" if result == "waived" else ""
            print(f"mutant {row['id']:>3} {row['unit']:<14} {row['test']:<28} {elapsed:5.0f}s  {result}{note}")
    unused = [number for number in waived if results.get(number, ("", 0))[0] == "failed"]
    summary = ", ".join(f"{count} {result}" for result, count in sorted(counts.items()))
    print(f"mutants: {len(rows)} rows in {time.time() - began:.0f}s: {summary}")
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
    run_parser.add_argument("--timeout", type=int, default=900, help="seconds for a build or a test")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2, help="cores in all")
    run_parser.add_argument("--parallel", type=int, help="rows in flight, two thirds of the cores by default")
    args = parser.parse_args()
    if args.verb == "draw":
        draw(args.count, args.seed, args.units, args.control)
        return 0
    parallel = args.parallel or max(1, 2 * args.jobs // 3)
    return run(os.path.abspath(args.build), args.only, args.timeout, args.jobs, parallel, args.units)


if __name__ == "__main__":
    sys.exit(main())
