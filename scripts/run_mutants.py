#!/usr/bin/env python3
import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import signal
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
COPIED = ("rtl", "dv")
MAX_WAIVED = 2

# A mutant's bench is compiled unoptimized, because its build costs far more than
# the short run that catches it (the csr bench: 55 s of CPU at -O0 against 203 s
# at -Os, and runs of 0.3 s against 0.1 s).
MUTANT_BUILD_OPTIONS = ["-MAKEFLAGS", "OPT_FAST=-O0", "-MAKEFLAGS", "OPT_SLOW=-O0"]


def read_table(path):
    """Returns the rows as dictionaries and a list of problems."""
    rows = []
    problems = []
    with open(path) as handle:
        for line_number, line in enumerate(handle, 1):
            text = line.rstrip("\n")
            if not text.strip() or text.startswith("#") or text.startswith("id\t"):
                continue
            fields = text.split("\t")
            if len(fields) < 8:
                problems.append(f"{os.path.relpath(path, ROOT)}:{line_number} has {len(fields)}"
                                " fields, not 8 or 9")
                continue
            row = dict(zip(("id", "unit", "file", "line", "old_text", "new_text", "test",
                            "enabled", "note"), fields + [""]))
            if row["enabled"] not in ("yes", "no", "waived") or not row["line"].isdigit():
                problems.append(f"{os.path.relpath(path, ROOT)}:{line_number} unparsed"
                                f" (enabled {row['enabled']!r}, line {row['line']!r})")
                continue
            row["line"] = int(row["line"])
            rows.append(row)
    return rows, problems


def apply_fault(copy_root, row):
    path = os.path.join(copy_root, row["file"])
    if not os.path.exists(path):
        return f"{row['file']} is gone"
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = row["line"] - 1
    if index >= len(lines) or row["old_text"] not in lines[index]:
        elsewhere = [str(number) for number, text in enumerate(lines, 1)
                     if row["old_text"] in text]
        if elsewhere:
            return (f"old text is not on line {row['line']} but on line {', '.join(elsewhere)}"
                    " (the row must follow it)")
        return (f"old text is gone from {row['file']} (the row leaves the table, and a"
                " replacement is drawn)")
    lines[index] = lines[index].replace(row["old_text"], row["new_text"], 1)
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return ""


def prove_equivalent(row, copy_root):
    """Proves the mutated module equal to the original with eqy. Returns (outcome, detail).

    Every module that it instantiates is a black box on both sides, so the
    proof holds whatever they do.
    """
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    with open(os.path.join(ROOT, row["file"])) as handle:
        used = set(re.findall(r"^\s*(vtr_\w+)\s*(?:#|\w+\s*\()", handle.read(), re.M))
    others = sorted(os.path.relpath(path, ROOT)
                    for path in glob.glob(os.path.join(ROOT, "rtl", "**", "*.v"), recursive=True)
                    if os.path.splitext(os.path.basename(path))[0] in used - {module})
    include = os.path.join(ROOT, "rtl")
    boxes = " ".join(os.path.join(ROOT, path) for path in others)

    def side(path):
        return (f"read_verilog -I {include} -lib {boxes}\n"
                f"read_verilog -I {include} {path}\nprep -top {module}\n")

    proof_dir = os.path.join(copy_root, "eqy")
    os.makedirs(proof_dir, exist_ok=True)
    with open(os.path.join(proof_dir, f"{row['id']}.eqy"), "w") as handle:
        handle.write("[gold]\n" + side(os.path.join(ROOT, row["file"])) + "\n")
        handle.write("[gate]\n" + side(os.path.join(copy_root, row["file"])) + "\n")
        handle.write("[strategy sat]\nuse sat\ndepth 5\n")
    log_path = os.path.join(proof_dir, "eqy.log")
    code, _, _ = run_tests.run_process(["eqy", "-f", f"{row['id']}.eqy"], log_path, 1200,
                                       proof_dir)
    where = os.path.relpath(log_path, ROOT)
    if code == 0:
        return "equivalent", f"eqy proved {module} equal to the original ({where})"
    return "error", f"eqy did not prove {module} equal, exit {code} ({where})"


def run_mutant(row, tests, out_dir, threads):
    """Returns (outcome, detail): killed, survived, equivalent, gone or error."""
    copy_root = os.path.join(out_dir, row["id"])
    shutil.rmtree(copy_root, ignore_errors=True)
    os.makedirs(copy_root)
    for folder in COPIED:
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(copy_root, folder), symlinks=True)
    problem = apply_fault(copy_root, row)
    if problem:
        return "gone", problem
    if row["enabled"] == "waived" and "equivalent (eqy)" in row["note"]:
        return prove_equivalent(row, copy_root)
    test = tests.get(row["test"])
    if test is None:
        return "error", f"no test named {row['test']!r} in the manifests"

    build_dir = os.path.join(copy_root, "build")
    binary, reason, _ = run_tests.verilator_build(test, copy_root, build_dir, threads, False,
                                                  options=MUTANT_BUILD_OPTIONS)
    if binary is None:
        return "error", f"{reason} ({os.path.relpath(build_dir, ROOT)}/build.log)"
    for seed in test.seeds:
        ok, reason, log_path, _, cpu = run_tests.verilator_run(test, seed, copy_root, build_dir,
                                                               binary, False)
        # A run stopped by the wall clock before its CPU limit was starved, not caught
        if reason == "time-out" and cpu < test.timeout - 1:
            return "error", f"wall-clock time-out, seed {seed} ({os.path.relpath(log_path, ROOT)})"
        if not ok:
            return "killed", f"{test.name} seed {seed}: {reason}"
    return "survived", f"{test.name} passed on seeds {','.join(map(str, test.seeds))}"


def main():
    parser = argparse.ArgumentParser(description="Runs the enabled rows of the mutant table.")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--only", default="", help="comma-separated ids, enabled or not")
    args = parser.parse_args()
    signal.signal(signal.SIGTERM, run_tests.stop_everything)
    signal.signal(signal.SIGINT, run_tests.stop_everything)

    table = os.path.join(ROOT, args.table)
    if not os.path.exists(table):
        print(f"FAIL mutants ({args.table} is missing)", flush=True)
        return 1
    rows, problems = read_table(table)
    tests, _ = run_tests.read_manifests(ROOT)
    tests = {test.name: test for test in tests}
    for problem in problems:
        print(f"FAIL mutants {problem}", flush=True)

    waived = [row for row in rows if row["enabled"] == "waived"]
    for row in waived:
        if not row["note"].partition("waived:")[2].strip():
            problems.append(f"{row['id']} is waived with no reason")
            print(f"FAIL mutant {row['id']} waived with no \"waived: reason\" in note", flush=True)
    if len(waived) > MAX_WAIVED:
        problems.append("too many waivers")
        print(f"FAIL mutants {len(waived)} rows waived, {MAX_WAIVED} at most", flush=True)

    if args.only:
        chosen = set(args.only.split(","))
        selected = [row for row in rows if row["id"] in chosen]
        for missing in sorted(chosen - {row["id"] for row in rows}):
            problems.append(missing)
            print(f"FAIL mutant {missing} (no such row in {args.table})", flush=True)
    else:
        selected = [row for row in rows if row["enabled"] in ("yes", "waived")]
    if not selected:
        print(f"mutants: no enabled row in {args.table}", flush=True)
        return 1 if problems else 0

    out_dir = os.path.abspath(args.out)
    os.makedirs(out_dir, exist_ok=True)
    threads = max(1, args.jobs // len(selected))

    # Rows whose tests may run longest start first, to avoid one left alone at the end
    def longest(row):
        test = tests.get(row["test"])
        return -(test.timeout * len(test.seeds)) if test else 0

    selected.sort(key=longest)
    counts = {"killed": 0, "survived": 0, "waived": 0, "gone": 0, "error": 0}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_mutant, row, tests, out_dir, threads): row for row in selected}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            try:
                outcome, detail = future.result()
            except Exception as error:  # a fault of the runner fails its row, not the others
                outcome, detail = "error", f"runner fault {error!r}"
            if outcome in ("survived", "equivalent") and row["enabled"] == "waived":
                outcome = "waived"
            counts[outcome] += 1
            status = "PASS" if outcome in ("killed", "waived") else "FAIL"
            print(f"{status} mutant {row['id']} {outcome} ({row['file']}:{row['line']}; {detail})",
                  flush=True)

    print(f"mutants: {counts['killed']} killed, {counts['survived']} survived,"
          f" {counts['waived']} survived and waived, {counts['gone']} whose line is gone,"
          f" {counts['error']} errors", flush=True)
    failed = counts["survived"] + counts["gone"] + counts["error"] + len(problems)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
