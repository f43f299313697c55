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

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "dv", "mutants")
TABLE = os.path.join(HERE, "mutants.csv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "active"]
MAX_WAIVED = 2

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

# each unit's files and the test its new rows name
UNITS = {
    "ingress": ("eph_ingress eph_ingress_lane eph_ingress_fifo", "unit:merger"),
    "merger": ("eph_merger eph_merge_node", "unit:merger"),
    "trace_buffer": ("eph_trace_buffer eph_commit_tracker", "top:full_capture"),
    "axi_port": ("eph_axi_port eph_axi_read eph_axi_write eph_axi_decode", "top:host_upload"),
    "queues": ("eph_write_queue eph_write_entries eph_read_queue eph_queue_status eph_age_matrix "
               "eph_insert_row_hit", "top:random_traffic"),
    "scheduler": ("eph_scheduler eph_sched_candidates eph_sched_refresh_power eph_sched_admit "
                  "eph_sched_ready eph_sched_oldest eph_sched_pick eph_sched_queue_pick eph_sched_select "
                  "eph_sched_issue eph_sched_mode eph_bank_table",
                  "unit:scheduler"),
    "timing_engine": ("eph_timing_engine eph_timing_spacings eph_slot_place", "unit:timing"),
    "refresh": ("eph_refresh", "unit:power"),
    "power": ("eph_power", "unit:power"),
    "addr_map": ("eph_addr_map", "top:random_traffic"),
    "counters": ("eph_counters", "top:pd_entry_exit"),
    "init_seq": ("eph_init_seq eph_phy_update", "top:full_capture"),
    "data_path": ("eph_data_path eph_write_data_path eph_read_data_path eph_read_enable", "top:random_traffic"),
    "regs": ("eph_regs eph_regs_file eph_regs_control eph_settings", "top:apb_errors"),
    "scrub": ("eph_scrub", "unit:scrub"),
    "fill": ("eph_fill", "unit:scrub"),
    "merge_buffer": ("eph_merge_buffer", "unit:write-data"),
    "rmw_track": ("eph_rmw_track", "ecc:ecc_rmw_outcomes"),
    "read_ecc_event": ("eph_read_ecc_event", "ecc:ecc_host_corrected"),
    "ecc_regs": ("eph_ecc_regs", "ecc:ecc_registers"),
    "ecc_codec": ("eph_ecc_encode eph_ecc_decode eph_ecc_pkg", "unit:ecc"),
    "sched_batch": ("eph_sched_batch", "unit:scheduler-ecc"),
}

CONTROL = re.compile(r"\b(if|case|state|valid|ready|pending|urgent|hit|full|empty|done|busy)\b")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|input|output|logic|typedef|assert|"
                  r"assume|cover|eph_\w+\s*:)")


def git(*arguments):
    return subprocess.run(["git", "-C", ROOT, *arguments], capture_output=True, text=True, check=True).stdout


def read_table(path=TABLE):
    with open(path, newline="") as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def mutate(text):
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, text.split("//")[0])
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    return None


def draw(count, seed, units, control_count):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    candidates = []
    for unit, (names, _) in UNITS.items():
        for path in [f"rtl/{name}.sv" for name in names.split()] if not units or unit in units else []:
            depth = 0
            for index, text in enumerate(open(os.path.join(ROOT, path)).read().split("\n")):
                # assertion blocks are left out
                depth += ("`ifndef SYNTHESIS" in text) - ("`endif" in text and depth > 0)
                new = mutate(text)
                if depth or SKIP.match(text) or (path, str(index + 1)) in taken or new in (None, text):
                    continue
                kind = "control" if CONTROL.search(text) else "data"
                candidates.append(f"{unit}\t{path}\t{index + 1}\t{kind}")

    # The random source is a hash stream of the seed, because the seed's text repeated made shuf
    # take neighbouring lines (rows 61 and below).
    with tempfile.NamedTemporaryFile() as source:
        source.write(b"".join(hashlib.sha256(f"{seed}:{block}".encode()).digest() for block in range(2048)))
        source.flush()
        shuffled = subprocess.run(["shuf", f"--random-source={source.name}"], input="\n".join(candidates) + "\n",
                                  capture_output=True, text=True, check=True).stdout.split("\n")
    control = (count + 1) // 2 if control_count is None else control_count
    picked = ([line for line in shuffled if line.endswith("\tcontrol")][:control]
              + [line for line in shuffled if line.endswith("\tdata")][:count - control])
    number = max(int(row["id"]) for row in rows)
    for line in picked:
        unit, path, line_number, kind = line.split("\t")
        number += 1
        text = open(os.path.join(ROOT, path)).read().split("\n")[int(line_number) - 1]
        rows.append({"id": str(number), "unit": unit, "file": path, "line": line_number, "kind": kind,
                     "old": text.strip(), "new": mutate(text).strip(), "test": UNITS[unit][1], "active": "yes"})
    with open(TABLE, "w", newline="") as handle:
        handle.write("# deliberate test bugs: each row is applied to a copy of rtl/, never to the product\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"drew {len(picked)} rows into {TABLE}")


def followed_line(row, revision):
    # The recorded line is followed through the file's changes since the row entered the table,
    # because a line moved by 30 lines can pass a nearer line of the same text.
    line = int(row["line"])
    added = git("log", "--reverse", "--format=%H", "-G", f"^{row['id']},{row['unit']},", "--", TABLE).split()
    try:
        drawn = git("show", f"{added[0]}:{row['file']}").split("\n") if added else []
    except subprocess.CalledProcessError:
        drawn = []
    if len(drawn) < line or drawn[line - 1].strip() != row["old"]:
        return line
    shift = 0
    diff = git("diff", "-U0", "--no-renames", added[0], revision, "--", row["file"])
    for hunk in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", diff, re.M):
        old_start, old_count, new_start, new_count = (int(hunk.group(n) or 1) for n in range(1, 5))
        if old_count and old_start <= line < old_start + old_count:
            return new_start + min(line - old_start, max(new_count - 1, 0))
        # a count of zero gives the line before the hunk as its start
        old_end = old_start + max(old_count, 1)
        if old_end > line:
            break
        shift = new_start + max(new_count, 1) - old_end
    return line + shift


def locate(row, lines, wanted):
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    return min(matches, key=lambda index: abs(index + 1 - wanted)) if matches else None


def applied(row, lines, index):
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    return "\n".join(lines[:index] + [indent + row["new"]] + lines[index + 1:])


def blanked(text):
    # comments and strings turned to spaces, so their brackets are not counted
    return re.sub(r'//[^\n]*|/\*.*?\*/|"[^"\n]*"', lambda match: re.sub(r"[^\n]", " ", match.group(0)), text,
                  flags=re.S)


def top_level(content, marks):
    depth = 0
    for index, char in enumerate(content):
        depth += (char in "([{") - (char in ")]}")
        if depth == 0 and char in marks:
            yield index


def closing(code, opening):
    depth = 0
    for index in range(opening, len(code)):
        depth += (code[index] == "(") - (code[index] == ")")
        if depth == 0:
            return index
    return len(code)


def wrap_span(code, line_start, low, high):
    # innermost parenthesized expression around the change, or the condition of a procedural loop
    depth, index = 0, low - 1
    while index >= line_start:
        depth += (code[index] == ")") - (code[index] == "(")
        if depth < 0:
            depth, end = 0, closing(code, index)
            content = code[index + 1:end]
            before = code[line_start:index].rstrip()
            if end >= high and not before.endswith("#") and not content.lstrip().startswith("."):
                if not list(top_level(content, ",;")):
                    return index + 1, end
                marks = list(top_level(content, ";"))
                if before.endswith("for") and "genvar" not in content and len(marks) == 2 and \
                        index + 1 + marks[0] < low and high <= index + 1 + marks[1]:
                    return index + 2 + marks[0], index + 1 + marks[1]
        index -= 1

    # else the right side of a one-line assignment, also after an if, or a field of an assignment pattern
    line_end = code.find("\n", low)
    line = code[line_start:line_end]
    guard = re.match(r"\s*if\s*\(", line)
    offset = closing(line, guard.end() - 1) + 1 if guard else 0
    match = re.match(r"(\s*(?:assign\s+)?[\w.\[\]:' +-]+?\s*<?=\s*)(.+?)\s*;\s*$", line[offset:])
    if match and line_start + offset + match.end(1) <= low and high <= line_start + offset + match.end(2):
        return line_start + offset + match.start(2), line_start + offset + match.end(2)
    match = re.match(r"(\s*\w+\s*:\s*)([^=;]+?)\s*,\s*$", line)
    if match and line_start + match.end(1) <= low and high <= line_start + match.end(2):
        return line_start + match.start(2), line_start + match.end(2)
    return None


def selection(row, text, index):
    # the span to wrap and its replacement, selecting the row's text on eph_mutant_pkg::row
    old, new = row["old"], row["new"]
    prefix = next((n for n in range(min(len(old), len(new))) if old[n] != new[n]), min(len(old), len(new)))
    suffix = next((n for n in range(min(len(old), len(new)) - prefix) if old[-1 - n] != new[-1 - n]),
                  min(len(old), len(new)) - prefix)
    line_start = sum(len(line) + 1 for line in text.split("\n")[:index])
    start = line_start + len(text.split("\n")[index]) - len(text.split("\n")[index].lstrip())
    low, high = start + prefix, start + len(old) - suffix
    span = wrap_span(blanked(text), line_start, low, high)
    if span is None:
        return None
    first, last = span
    first += len(text[first:last]) - len(text[first:last].lstrip())
    changed = text[first:low] + new[prefix:len(new) - suffix] + text[high:last]
    return first, last, f"(eph_mutant_pkg::row == {row['id']}) ? ({changed}) : ({text[first:last]})"


SELECTION = """package eph_mutant_pkg;
  function automatic int unsigned chosen();
    int unsigned value = 0;
    void'($value$plusargs("mutant=%d", value));
    if (value != 0) $display("mutant %0d selected", value);
    return value;
  endfunction
  int unsigned row = chosen();
endpackage
"""

PROOF = """[gold]
read_slang -DSYNTHESIS {others} {gold}{parameters} --top {top}
prep -top {top}
{gold_extra}
[gate]
read_slang -DSYNTHESIS {others} {gate}{parameters} --top {top}
prep -top {top}
{gate_extra}
{sections}"""

# The sat strategy passed a plainly different clear branch on the asynchronous-reset registers, so
# the partitions go to sby.
STRATEGY = "[strategy sby]\nuse sby\ndepth 5\nengine smtbmc bitwuzla\n"


def proof_job(row, base, gate):
    # a row's own settings (eqy/ID.eqy) add to the gold and gate scripts, give parameters of both reads
    # and may replace the strategy
    path = os.path.join(HERE, "eqy", f"{row['id']}.eqy")
    settings = open(path).read() if os.path.exists(path) else ""
    parts = re.split(r"^(\[[^\]]+\])\s*$", settings, flags=re.M)
    sections = {name: body.strip() for name, body in zip(parts[1::2], parts[2::2])}
    parameters = "".join(f" -G {line.strip()}" for line in sections.pop("[parameters]", "").split("\n")
                         if line.strip() and not line.strip().startswith("#"))
    extra = {name: sections.pop(f"[{name}]", "") for name in ("gold", "gate")}
    rest = "".join(f"{name}\n{body}\n\n" for name, body in sections.items())
    top = os.path.splitext(os.path.basename(row["test"][4:]))[0]
    others = " ".join(os.path.join(base, line.strip()) for line in open(os.path.join(base, "rtl", "eph_dmc.f"))
                      if line.strip() and line.strip() != row["test"][4:] and not line.startswith(("+", "-", "#", "/")))
    job = PROOF.format(others=others, gold=os.path.join(base, row["test"][4:]), gate=gate, top=top,
                       parameters=parameters, gold_extra=extra["gold"] and extra["gold"] + "\n",
                       gate_extra=extra["gate"] and extra["gate"] + "\n", sections=rest)
    return job if "[strategy" in rest else job + STRATEGY


def bench(test):
    # every top-level test of a build runs on one testbench
    return test.replace(":", "-") if test.startswith("unit:") else test.split(":")[0]


def priority(name):
    # the top-level builds and the scheduler's testbenches, whose builds and runs take minutes, first
    first = ("ecc", "top", "unit-scheduler-ecc", "unit-scheduler")
    return (first.index(name) if name in first else len(first), name)


def prepare(build, only):
    if git("rev-parse", "--is-shallow-repository").strip() == "true":
        sys.exit("mutants: a shallow clone holds no history to follow the rows' lines through")
    revision = git("rev-parse", "HEAD").strip()
    rows = [row for row in read_table() if row["active"] == "yes" and (not only or row["id"] in only)]
    for folder in ("base", "carry", "results"):
        os.makedirs(os.path.join(build, folder))
    shutil.copy(TABLE, os.path.join(build, "mutants.csv"))
    archive = subprocess.run(["git", "-C", ROOT, "archive", revision], capture_output=True, check=True).stdout
    for folder in ("base", "carry"):
        subprocess.run(["tar", "-x", "-C", os.path.join(build, folder)], input=archive, check=True)
    base, carry = os.path.join(build, "base"), os.path.join(build, "carry")

    # each row alone on a copy of rtl/, where it is elaborated and, for a proof, read
    rules, spans, proofs, tests = [], {}, {}, set()
    for row in rows:
        lines = open(os.path.join(base, row["file"])).read().split("\n")
        index = locate(row, lines, followed_line(row, revision))
        if index is None:
            open(os.path.join(build, "results", row["id"]), "w").write(f"gone its text is no longer in {row['file']}\n")
            continue
        alone = os.path.join(build, "alone", row["id"])
        shutil.copytree(os.path.join(base, "rtl"), os.path.join(alone, "rtl"))
        open(os.path.join(alone, row["file"]), "w").write(applied(row, lines, index))
        open(os.path.join(alone, "line"), "w").write(f"{index + 1}\n")
        if row["test"].startswith("eqy:"):
            job = proof_job(row, base, os.path.join(alone, row["test"][4:]))
            reference = proof_job(row, base, os.path.join(base, row["test"][4:]))
            # the unchanged file is proved once for each distinct text of the rows' settings
            if reference not in proofs:
                proofs[reference] = f"reference-{row['id']}"
                rules.append(f"$(eval $(call MUTANT_PROOF_REFERENCE,{proofs[reference]}))")
            for name, text in ((f"row-{row['id']}", job), (proofs[reference], reference)):
                os.makedirs(os.path.join(build, "proofs", name), exist_ok=True)
                open(os.path.join(build, "proofs", name, "row.eqy"), "w").write(text)
            rules.append(f"$(eval $(call MUTANT_PROOF,{row['id']}))")
            open(os.path.join(alone, "reference"), "w").write(f"proofs/{proofs[reference]}/status\n")
            continue
        kind, name = row["test"].split(":")
        open(os.path.join(alone, "reference"), "w").write(f"refs/{kind}-{name}\n")
        text = open(os.path.join(carry, row["file"])).read()
        span = selection(row, text, index)
        taken = spans.setdefault(row["file"], [])
        if span and not any(span[0] < other[1] and other[0] < span[1] for other in taken):
            taken.append(span)
            rules.append(f"$(eval $(call MUTANT_CARRIED,{row['id']},{kind},{name},{bench(row['test'])}))")
            tests.add(row["test"])
            continue

        # a row that cannot be wrapped, or meets another row's wrapped text, has a copy of its own
        own = os.path.join(build, "own", row["id"])
        os.makedirs(own)
        subprocess.run(["tar", "-x", "-C", own], input=archive, check=True)
        shutil.copy(os.path.join(alone, row["file"]), os.path.join(own, row["file"]))
        rules.append(f"$(eval $(call MUTANT_OWN,{row['id']},{kind},{name}))")
        tests.add(row["test"])

    # the carrying copy, with the selection package ahead of the RTL of every file list that names a
    # package, because the codec's testbench reads the ECC package alone
    for path, file_spans in spans.items():
        text = open(os.path.join(carry, path)).read()
        for first, last, replacement in sorted(file_spans, reverse=True):
            text = text[:first] + replacement + text[last:]
        open(os.path.join(carry, path), "w").write(text)
    open(os.path.join(carry, "rtl", "eph_mutant_pkg.sv"), "w").write(SELECTION)
    for folder, _, names in os.walk(carry):
        for name in (name for name in names if name.endswith(".f")):
            lines = open(os.path.join(folder, name)).read().split("\n")
            if any(line.strip() in ("rtl/eph_pkg.sv", "rtl/eph_ecc_pkg.sv") for line in lines):
                first = next(n for n, line in enumerate(lines) if line.strip().startswith("rtl/"))
                open(os.path.join(folder, name), "w").write("\n".join(lines[:first] + ["rtl/eph_mutant_pkg.sv"]
                                                                      + lines[first:]))

    # each test also runs on the carrying copy with no row selected, for the rows of own copies too
    rules = [f"$(eval $(call MUTANT_BENCH,{name}))" for name in sorted({bench(test) for test in tests}, key=priority)] + \
        [f"$(eval $(call MUTANT_REFERENCE,{test.replace(':', ',')},{bench(test)}))" for test in sorted(tests)] + rules
    open(os.path.join(build, "rows.mk"), "w").write("\n".join(rules) + "\n")


def report(build):
    waivers = {}
    for line in open(os.path.join(HERE, "waivers.txt")):
        if line.strip() and not line.startswith("#"):
            number, reason = line.split(None, 1)
            waivers[number] = reason.strip()
    if len(waivers) > MAX_WAIVED:
        sys.exit(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVED} are allowed")

    def status(path):
        path = os.path.join(build, path)
        return (open(path).read().strip() if os.path.exists(path) else "none no result").partition(" ")[::2]

    def read(row, name, default):
        path = os.path.join(build, "alone", row["id"], name)
        return open(path).read().strip() if os.path.exists(path) else default

    # the rows that prepare took, including those whose text is gone
    rows = [row for row in read_table(os.path.join(build, "mutants.csv")) if row["active"] == "yes"
            and (os.path.exists(os.path.join(build, "results", row["id"]))
                 or os.path.exists(os.path.join(build, "alone", row["id"])))]
    counts, unused, gone = {}, [], []
    for row in rows:
        outcome, note = status(os.path.join("results", row["id"]))
        proof = row["test"].startswith("eqy:")
        if outcome in ("passed", "failed"):
            reference, reason = status(read(row, "reference", "no reference"))
            if reference != "passed":
                outcome, note = "none", reason if reference == "none" else "its test fails on the unchanged copy"
        if outcome == ("passed" if proof else "failed"):
            result = "equivalent" if proof else "killed"
            unused += [row["id"]] if row["id"] in waivers else []
        elif outcome in ("passed", "failed"):
            result = "waived" if row["id"] in waivers else "SURVIVED"
        else:
            result = f"NOT RUN ({note})"
            gone += [row["id"]] if outcome == "gone" else []
        counts[result.split(" (")[0]] = counts.get(result.split(" (")[0], 0) + 1
        seconds = note if outcome in ("passed", "failed") else "-"
        reason = f"  ({waivers[row['id']]})" if result == "waived" else ""
        print(f"mutant {row['id']:>3} {row['unit']:<14} {row['test']:<26} line {read(row, 'line', 'gone'):>4} "
              f"{seconds:>5}s  {result}{reason}")
    print(f"mutants: {len(rows)} rows: " + ", ".join(f"{count} {result}" for result, count in sorted(counts.items())))
    for number in gone:
        print(f"mutants: row {number}'s text is gone, so the row leaves the table (active no)")
    if unused:
        print(f"mutants: waived rows now killed, drop their waivers: {' '.join(unused)}")
    return 0 if rows and set(counts) <= {"killed", "equivalent", "waived"} else 1


def main():
    parser = argparse.ArgumentParser(description="one-line RTL faults, each run against its named test")
    sub = parser.add_subparsers(dest="verb", required=True)
    drawing = sub.add_parser("draw", help="append rows on lines drawn with shuf")
    drawing.add_argument("--count", type=int, default=30)
    drawing.add_argument("--seed", type=int, default=1)
    drawing.add_argument("--units", nargs="*")
    drawing.add_argument("--control", type=int, help="rows from control lines, half by default")
    preparing = sub.add_parser("prepare", help="write the copies and the run's rules into a build folder")
    preparing.add_argument("build")
    preparing.add_argument("only", nargs="*", help="row numbers, every active row by default")
    sub.add_parser("report", help="print the results of a run").add_argument("build")
    args = parser.parse_args()
    if args.verb == "draw":
        draw(args.count, args.seed, args.units, args.control)
    elif args.verb == "prepare":
        prepare(os.path.abspath(args.build), args.only)
    else:
        return report(os.path.abspath(args.build))
    return 0


if __name__ == "__main__":
    sys.exit(main())
