#!/usr/bin/env python3
import argparse
import concurrent.futures
import glob
import os
import re
import signal
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
MODES = ("bmc", "prove", "cover")
DEFAULT_DEPTH = 20  # SymbiYosys's own default when a task sets none


# PROOF FILES

def read_sections(path):
    sections = {}
    current = None
    with open(path) as handle:
        for line in handle:
            text = line.rstrip("\n")
            header = re.fullmatch(r"\s*\[(\w+)\]\s*", text)
            if header:
                current = header.group(1)
                sections.setdefault(current, [])
            elif current is not None:
                sections[current].append(text)
    return sections


def read_tasks(sections):
    """Returns every task name, in order, and the ones that run by default.

    A task marked ": default" runs by default, and without such a mark every
    task above a "--" line does. The "--" line itself is no task.
    """
    tasks = []
    marked = []
    after_separator = False
    for text in sections.get("tasks", []):
        text = text.split("#")[0].strip()
        if not text:
            continue
        if text == "--":
            after_separator = True
            continue
        names, _, tags = text.partition(":")
        for name in names.split():
            tasks.append((name, after_separator))
            if "default" in tags.split():
                marked.append(name)
    if marked:
        return [name for name, _ in tasks], marked
    return [name for name, _ in tasks], [name for name, later in tasks if not later]


def task_option(sections, task, key):
    """Returns an option's value for one task, or None. A task's own line wins."""
    value = None
    for text in sections.get("options", []):
        text = text.split("#")[0].strip()
        match = re.fullmatch(r"(?:([\w\s]+):\s*)?(\w+)\s+(\S+)", text)
        if not match or match.group(2) != key:
            continue
        tags = match.group(1)
        if tags is None:
            if value is None:
                value = match.group(3)
        elif task in tags.split():
            value = match.group(3)
    return value


# RUNS

def run_task(proof, task, out_dir, timeout):
    """Returns (ok, line) for one task of one proof file."""
    name = os.path.splitext(os.path.basename(proof))[0]
    label = f"formal {name} {task}" if task else f"formal {name}"
    sections = read_sections(proof)
    mode = task_option(sections, task, "mode")
    if mode not in MODES:
        return False, f"FAIL {label} (mode {mode!r} is not one of {', '.join(MODES)})"
    depth = task_option(sections, task, "depth")
    if depth is None:
        depth = str(DEFAULT_DEPTH)
    if not depth.isdigit():
        return False, f"FAIL {label} (depth {depth!r} unparsed)"

    # SymbiYosys names the task's folder after the prefix and the task, and
    # keeps a status database in a folder named by the prefix alone. Tasks of
    # one proof file run at once, so each task gets a prefix of its own, or
    # they race on that database.
    prefix = os.path.join(out_dir, task or "default", name)
    os.makedirs(os.path.dirname(prefix), exist_ok=True)
    log_path = os.path.join(out_dir, f"{name}_{task}.log" if task else f"{name}.log")
    command = ["sby", "-f", "--prefix", prefix, os.path.basename(proof)] + ([task] if task else [])
    # A time-out kills the solvers with SymbiYosys, because they share its process group
    code, seconds, cpu = run_tests.run_process(command, log_path, timeout, os.path.dirname(proof))
    where = os.path.relpath(log_path, ROOT)
    if code is None:
        return False, f"FAIL {label} (undecided: time-out after {timeout:.0f} s; {where})"

    # The run ends with one DONE line, and only PASS with exit 0 is a result
    status = None
    with open(log_path, errors="replace") as log:
        for line in log:
            match = re.search(r"\bDONE \((\w+), rc=(\d+)\)", line)
            if match:
                status = match.group(1)
    if status is None:
        return False, f"FAIL {label} (no DONE line, exit {code}; {where})"
    if status != "PASS" or code != 0:
        outcome = "undecided" if status in ("UNKNOWN", "TIMEOUT") else status.lower()
        return False, f"FAIL {label} ({outcome}, exit {code}; {where})"
    if mode == "bmc":
        claim = f"bounded, depth {depth}: no assertion fails in {depth} steps from reset"
    elif mode == "prove":
        claim = "unbounded: every assertion holds in every reachable state"
    else:
        claim = f"every cover statement reached within depth {depth}"
    return True, f"PASS {label} ({claim}; {seconds:.0f} s, {cpu:.0f} s CPU)"


def main():
    parser = argparse.ArgumentParser(description="Runs every SymbiYosys proof under dv/formal.")
    parser.add_argument("--out", default="build/formal")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=1800, help="seconds a task")
    parser.add_argument("--tasks", choices=("default", "all"), default="all",
                        help="the tasks that run without a name, or every task of a file")
    args = parser.parse_args()
    signal.signal(signal.SIGTERM, run_tests.stop_everything)
    signal.signal(signal.SIGINT, run_tests.stop_everything)

    out_dir = os.path.abspath(args.out)
    os.makedirs(out_dir, exist_ok=True)
    proofs = sorted(glob.glob(os.path.join(ROOT, "dv", "formal", "**", "*.sby"), recursive=True))
    if not proofs:
        print("FAIL formal (no .sby file under dv/formal)", flush=True)
        return 1

    jobs = []
    failed = 0
    for proof in proofs:
        names, defaults = read_tasks(read_sections(proof))
        chosen = names if args.tasks == "all" else defaults
        if names and not chosen:
            print(f"FAIL formal {os.path.relpath(proof, ROOT)} (no task runs by default)",
                  flush=True)
            failed += 1
            continue
        jobs += [(proof, task) for task in (chosen or [""])]

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_task, proof, task, out_dir, args.timeout)
                   for proof, task in jobs]
        for future in concurrent.futures.as_completed(futures):
            try:
                ok, line = future.result()
            except Exception as error:  # a fault of the runner fails its task, not the others
                ok, line = False, f"FAIL formal runner fault {error!r}"
            print(line, flush=True)
            failed += 0 if ok else 1
    print(f"formal: {len(jobs)} tasks run, {failed} failed", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
