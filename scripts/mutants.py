#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs) against the unit tests."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# OPERATORS
# Tried in this order, and only the first match on a line is replaced
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("<=", "<"),
    (">=", ">"),
    ("&&", "||"),
    ("||", "&&"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("~", ""),
    ("!", ""),
]

UNITS = ["common", "host", "corr", "code", "ctx", "dfe", "loop", "lock", "fft", "rsmp", "acq"]
# Baselines by the length of their mutant test, longest first
LONGEST_FIRST = ["ctx", "host", "lock", "acq", "corr", "code", "loop", "fft", "dfe", "common", "rsmp"]
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
HEADER = "# Deliberate test bugs: each row is applied to a copy of the tree, never to the product.\n"

# LINE SELECTION
CONTROL = re.compile(r"\b(if|else|case)\b|(?<![a-z])(valid|ready|state|enable|start|done|full|empty|last"
                     r"|first|pending|busy|grant|req)(?![a-z])")
SKIP = re.compile(r"^\s*(//|/\*|\*|`|import|module|endmodule|parameter|localparam|typedef|input|output"
                  r"|assert|assume|cover|property|endproperty|function|endfunction|task|endtask|genvar"
                  r"|logic|wire|reg)\b")
SYSTEM_TASK = re.compile(r"\$(display|error|fatal|warning|info|sformatf|write)|: g_bad_")
DECLARATION = re.compile(r"^\s*(parameter|localparam|typedef)\b")


def assignment_end(code):
    # The first `=` or `<=` outside brackets assigns, so everything up to it
    # (condition, target, case label) is left alone.
    depth = 0
    for index, char in enumerate(code):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and code.startswith("<=", index) and code[index - 1:index] != "<":
            return index + 2
        elif depth == 0 and char == "=" and code[index - 1:index] not in ("=", "!", "<", ">") \
                and code[index + 1:index + 2] != "=":
            return index + 1
    return 0


def mutate(text):
    code, sep, comment = text.partition("//")
    head = code[:assignment_end(code)]
    body = code[len(head):]
    for old, new in OPERATORS:
        if old in body:
            return head + body.replace(old, new, 1) + sep + comment
    return None


def candidate_lines(unit):
    lines = []
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        depth = 0
        continued = None
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            directive = text.strip()
            code = text.split("//")[0].rstrip()

            # Macro bodies and constant tables spread over several lines
            if continued == "macro" or directive.startswith("`define"):
                continued = "macro" if code.endswith("\\") else None
                continue
            if continued == "declaration" or DECLARATION.match(text):
                continued = None if ";" in code else "declaration"
                continue
            if depth:
                if directive.startswith(("`ifdef", "`ifndef")):
                    depth += 1
                elif directive.startswith("`endif"):
                    depth -= 1
                continue
            if directive.startswith("`ifndef SYNTHESIS"):
                depth = 1
                continue
            if SKIP.match(text) or SYSTEM_TASK.search(text) or not directive:
                continue
            if mutate(text) is None:
                continue
            kind = "control" if CONTROL.search(text.split("//")[0]) else "data"
            lines.append((path.relative_to(ROOT).as_posix(), number, kind, text))
    return lines


def shuffled(items, seed):
    feed = "".join(f"{index}\n" for index in range(len(items)))
    result = subprocess.run(["bash", "-c", f"shuf --random-source=<(yes {seed})"],
                            input=feed, capture_output=True, text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]


# TABLE
def read_table(table):
    if not table.exists():
        return []
    with table.open() as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))


def write_table(table, rows):
    table.parent.mkdir(parents=True, exist_ok=True)
    with table.open("w", newline="") as handle:
        handle.write(HEADER)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def quotas(units, count):
    # The remainder goes to the units with the most candidate lines
    sizes = {unit: len(candidate_lines(unit)) for unit in units}
    share = {unit: count // len(units) for unit in units}
    for unit in sorted(units, key=lambda unit: -sizes[unit])[:count % len(units)]:
        share[unit] += 1
    return share


def draw(args):
    table = Path(args.table)
    rows = read_table(table)
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    share = quotas(args.units, args.count)
    pools = {unit: shuffled(candidate_lines(unit), f"{args.seed}-{unit}") for unit in args.units}

    # Rows are drawn round-robin over the units with the kind alternating,
    # so control and data lines stay balanced over the whole draw.
    order = [unit for round_index in range(max(share.values()))
             for unit in args.units if share[unit] > round_index]
    for position, unit in enumerate(order):
        wanted = "control" if position % 2 == 0 else "data"
        pool = [line for line in pools[unit] if (line[0], str(line[1])) not in taken]
        preferred = [line for line in pool if line[2] == wanted] or pool
        if not preferred:
            sys.exit(f"no candidate line left in rtl/{unit}")
        path, number, kind, text = preferred[0]
        rows.append({"id": str(next_id), "unit": unit, "file": path, "line": str(number), "kind": kind,
                     "old": text.strip(), "new": mutate(text).strip(), "test": f"dv/unit/{unit} mutant-test"})
        taken.add((path, str(number)))
        next_id += 1
    write_table(table, rows)
    print(f"{len(order)} rows added to {table}")


# RUN
FAILURE = re.compile(r"FAIL|%Error|%Fatal|Assertion failed|watchdog|ERROR|mismatch|Error \d")
FAILED_TARGET = re.compile(r"^make(?:\[\d+\])?: \*\*\* \[[^\]]*: ([^\]]+)\] Error")


def copy_tree(work):
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))


def compiler_cache(work):
    # The copies of one unit differ in one line, so most generated C++ files are identical
    # between them when Verilator leaves them ungrouped. ccache serves those from the
    # baseline's build. Paths are taken relative to the copy, so that the copies of
    # different rows share entries.
    if not shutil.which("ccache"):
        return {}
    return {"OBJCACHE": "ccache", "CCACHE_DIR": str(work.parent / "ccache"), "CCACHE_BASEDIR": str(work),
            "CCACHE_NOHASHDIR": "1", "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,"
            "include_file_ctime", "CCACHE_MAXSIZE": "20G"}


def make(work, unit_dir, target, log, timeout, threads, jobs=1):
    # Mutant copies are built without coverage, which only slows their builds and runs
    command = ["make", "--no-print-directory", f"-j{jobs}", "-C", unit_dir, target, f"THREADS={threads}",
               "COVERAGE=", "VERILATOR_EXTRA=--output-groups 0 --output-split 5000"]
    with log.open("a") as handle:
        handle.write(f"$ {' '.join(command)}\n")
        handle.flush()
        process = subprocess.Popen(command, cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True, env={**os.environ, **compiler_cache(work)})
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # The simulator runs under make, so the whole group is stopped
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            raise


def evidence(log):
    text = log.read_text(errors="replace").splitlines()
    test = [match.group(1) for line in text if (match := FAILED_TARGET.match(line))]
    lines = [line.strip() for line in text if FAILURE.search(line) and not FAILED_TARGET.match(line)]
    return (test[0] if test else ""), (lines[0][:160] if lines else "")


def run_one(row, build, timeout, threads, keep, test_jobs=1):
    # Row ids are numbers, the unmutated baselines are named after their unit
    name = f"m{row['id']}" if row["id"].isdigit() else row["id"]
    work = Path(build).resolve() / name
    log = Path(build).resolve() / f"{name}.log"
    log.unlink(missing_ok=True)
    copy_tree(work)
    if row.get("file"):
        target = work / row["file"]
        lines = target.read_text().splitlines(keepends=True)
        index = locate(lines, row)
        if index is None:
            shutil.rmtree(work)
            return row, "line gone", "", "", 0.0
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
        target.write_text("".join(lines))
    unit_dir = row["test"].split()[0]
    start = time.monotonic()
    try:
        if make(work, unit_dir, "mutant-build", log, timeout, threads):
            verdict = "build error"
        else:
            verdict = "killed" if make(work, unit_dir, "mutant-test", log, timeout, threads, test_jobs) else "survived"
    except subprocess.TimeoutExpired:
        verdict = "wall-clock timeout"
    elapsed = time.monotonic() - start
    test, line = evidence(log) if verdict == "killed" else ("", "")
    if not keep:
        shutil.rmtree(work)
    return row, verdict, test, line, elapsed


def locate(lines, row):
    # A row follows its line when edits above it only moved it. The nearest
    # line with the same text is taken, and None means the line is gone.
    wanted = int(row["line"]) - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    return min(matches, key=lambda index: abs(index - wanted)) if matches else None


def read_reasons(path):
    if not path.exists():
        return {}
    with path.open() as handle:
        rows = csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t")
        return {row["id"]: row["reason"] for row in rows}


def run(args):
    table = Path(args.table)
    rows = read_table(table)
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)

    # Every unit's mutant test must pass on the unmutated tree first, or
    # its mutants would be counted as killed by a broken test. A unit's rows
    # start as soon as its own baseline has passed, so the short units do not
    # wait for the ctx baseline, and the baselines start longest first.
    rank = lambda unit: LONGEST_FIRST.index(unit) if unit in LONGEST_FIRST else len(LONGEST_FIRST)
    units = sorted({row["unit"] for row in rows}, key=lambda unit: (rank(unit), unit))
    baselines = [{"id": f"base_{unit}", "unit": unit, "test": f"dv/unit/{unit} mutant-test"} for unit in units]
    broken = set()
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        pending = {pool.submit(run_one, row, build, args.timeout, args.threads, False, args.test_jobs): True
                   for row in baselines}
        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for job in done:
                is_baseline = pending.pop(job)
                row, verdict, test, line, elapsed = job.result()
                if is_baseline:
                    outcome = "passed" if verdict == "survived" else f"failed ({verdict})"
                    print(f"baseline {row['unit']:<6} {outcome} in {elapsed:.0f} s", flush=True)
                    if verdict != "survived":
                        broken.add(row["unit"])
                        continue
                    for mutant in rows:
                        if mutant["unit"] == row["unit"]:
                            pending[pool.submit(run_one, mutant, build, args.timeout, args.threads, args.keep,
                                                args.test_jobs)] = False
                    continue
                results[row["id"]] = (verdict, test, line, elapsed)
                print(f"mutant {row['id']:>3} {row['unit']:<6} {row['kind']:<7} {verdict} in {elapsed:.0f} s"
                      f"{' by ' + test if test else ''}{': ' + line if line else ''}", flush=True)
    for row in rows:
        if row["unit"] in broken:
            results[row["id"]] = ("baseline failed", "", "", 0.0)

    with (build / "results.tsv").open("w") as handle:
        handle.write("id\tunit\tkind\tverdict\ttest\tevidence\tseconds\n")
        for row in rows:
            verdict, test, line, elapsed = results[row["id"]]
            handle.write(f"{row['id']}\t{row['unit']}\t{row['kind']}\t{verdict}\t{test}\t{line}\t{elapsed:.0f}\n")

    # A survivor passes only with an equivalence argument or one of at most two waivers
    waivers = read_reasons(table.parent / "waivers.tsv")
    equivalent = read_reasons(table.parent / "equivalent.tsv")
    verdicts = [results[row["id"]][0] for row in rows]
    survived = [row["id"] for row in rows if results[row["id"]][0] == "survived"]
    other = [f"{row['id']} ({results[row['id']][0]})" for row in rows
             if results[row["id"]][0] not in ("killed", "survived")]
    waived = [mutant for mutant in survived if mutant in waivers]
    proved = [mutant for mutant in survived if mutant in equivalent]
    print(f"{verdicts.count('killed')} killed, {len(survived)} survived ({len(proved)} equivalent, "
          f"{len(waived)} waived), {len(other)} not run")
    if other:
        print("not run: " + ", ".join(other))
    unwaived = [mutant for mutant in survived if mutant not in waivers and mutant not in equivalent]
    if unwaived:
        print("survivors without a test, an equivalence argument or a waiver: " + ", ".join(unwaived))
    if len(waivers) > 2:
        print(f"{len(waivers)} waivers, at most 2 are allowed")
        return 1
    return 1 if unwaived or other or broken else 0


# EQUIVALENCE
def equiv_sources(row):
    # The unit's packages and the common library, whose modules units
    # instantiate, less the file under test, which is read on its own
    listing = (ROOT / "rtl" / row["unit"] / f"svr_{row['unit']}.f").read_text().split()
    names = [name if "/" in name else f"rtl/{row['unit']}/{name}" for name in listing]
    common = sorted(path.relative_to(ROOT).as_posix() for path in (ROOT / "rtl" / "common").glob("*.sv"))
    sources = ["rtl/svr_pkg.sv"] + [name for name in names if name.endswith("_pkg.sv")] + common
    return [name for name in sources if name != row["file"]]


def equiv(args):
    rows = [row for row in read_table(Path(args.table)) if row["id"] in args.ids]
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    failed = 0
    for row in rows:
        source = (ROOT / row["file"]).read_text()
        lines = source.splitlines(keepends=True)
        index = locate(lines, row)
        if index is None:
            print(f"mutant {row['id']}: line gone")
            failed += 1
            continue
        module = re.search(r"^module\s+(\w+)", source, re.MULTILINE).group(1)
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
        gate = re.sub(rf"^module\s+{module}\b", f"module {module}_mutant", "".join(lines), flags=re.MULTILINE)
        gate_file = build / f"m{row['id']}_gate.sv"
        gate_file.write_text(gate)

        # Both versions are read at once, so the gold module keeps its own name
        packages = " ".join(str(ROOT / name) for name in equiv_sources(row))
        overrides = " ".join(f"-G {value}" for value in args.param)
        script = build / f"m{row['id']}.ys"
        script.write_text(
            f"read_slang -D SYNTHESIS {overrides} {packages} {ROOT / row['file']} {gate_file} "
            f"--top {module} --top {module}_mutant\n"
            f"proc\nmemory\nopt_clean\nrename {module} gold\nrename {module}_mutant gate\nflatten gold gate\n"
            f"async2sync\nequiv_make gold gate equiv\nhierarchy -top equiv\n"
            f"equiv_simple -seq {args.depth}\nequiv_induct -seq {args.depth}\nequiv_status -assert\n")
        log = build / f"m{row['id']}_yosys.log"
        result = subprocess.run(["yosys", "-q", "-l", str(log), str(script)], capture_output=True, text=True)
        status = [line.strip() for line in log.read_text().splitlines() if "unproven" in line and "Of those" in line]
        verdict = "proven equivalent" if result.returncode == 0 else "not proven"
        print(f"mutant {row['id']} ({module}{', ' + overrides if overrides else ''}): {verdict}"
              f"{': ' + status[-1] if status else ''}")
        failed += result.returncode != 0
    return 1 if failed or not rows else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw", help="add rows to the table, never rewriting old ones")
    draw_parser.add_argument("--table", required=True)
    draw_parser.add_argument("--units", nargs="+", default=UNITS, choices=UNITS)
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="1")
    list_parser = sub.add_parser("lines", help="print the candidate lines of a unit")
    list_parser.add_argument("unit", choices=UNITS)
    run_parser = sub.add_parser("run", help="apply each row to a copy of the tree and run its unit test")
    run_parser.add_argument("--table", required=True)
    run_parser.add_argument("--build", required=True)
    run_parser.add_argument("--units", nargs="*")
    run_parser.add_argument("--ids", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=6)
    run_parser.add_argument("--threads", type=int, default=1, help="Verilator threads of each build")
    run_parser.add_argument("--test-jobs", type=int, default=4, help="runs at once in each mutant test")
    run_parser.add_argument("--timeout", type=int, default=1800, help="seconds for each make step")
    run_parser.add_argument("--keep", action="store_true", help="keep each mutant's copy of the tree")
    equiv_parser = sub.add_parser("equiv", help="prove a row equivalent to the original with Yosys")
    equiv_parser.add_argument("--table", required=True)
    equiv_parser.add_argument("--build", required=True)
    equiv_parser.add_argument("--ids", nargs="+", required=True)
    equiv_parser.add_argument("--param", nargs="*", default=[], help="parameter overrides, Name=Value")
    equiv_parser.add_argument("--depth", type=int, default=4, help="induction depth in clocks")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "lines":
        for path, number, kind, text in candidate_lines(args.unit):
            print(f"{path}:{number}\t{kind}\t{text.strip()}\t->\t{mutate(text).strip()}")
        return 0
    if args.command == "equiv":
        return equiv(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
