#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

HERE = pathlib.Path("dv/formal")
RTL_COPY = "rtl"
# The .sby files name the RTL copy under the default build folder. Every run rewrites that
# prefix, so a proof never reads a copy left by another build folder.
SBY_RTL = f"build/formal/{RTL_COPY}/"


def stage_sby(sby, rtl, dest):
    dest.parent.mkdir(parents=True, exist_ok=True)
    dest.write_text(sby.read_text().replace(SBY_RTL, f"{rtl}/"))
    return dest


def read_list(path):
    entries = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            words = line.split(None, 1)
            if words and not words[0].startswith("#"):
                entries[words[0]] = words[1].strip() if len(words) > 1 else ""
    return entries


# RTL COPY
# Every function is made automatic in the copy. The read_slang front end keeps the
# locals of a static function as nets, and a function called from two processes then
# gets two drivers. Synthesis treats both forms alike.
def copy_rtl(dest):
    dest.mkdir(parents=True, exist_ok=True)
    sources = sorted(pathlib.Path("rtl").glob("*/*.v")) + [pathlib.Path("rtl/include/lw_defs.vh")]
    pattern = re.compile(r"^(\s*)function(\s+automatic)?\s", re.M)
    for src in sources:
        text = pattern.sub(r"\1function automatic ", src.read_text())
        (dest / src.name).write_text(text)


def run_sby(sby, work, timeout):
    # A status file left by an earlier run must never be read as this run's result.
    if work.exists():
        shutil.rmtree(work)
    start = time.monotonic()
    # The solver runs in the process group of sby, so a time-out stops the whole group.
    proc = subprocess.Popen(["sby", "-f", str(sby), "-d", str(work)], stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGTERM)
        try:
            output, _ = proc.communicate(timeout=30)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            output, _ = proc.communicate()
        return "TIMEOUT", time.monotonic() - start, output
    seconds = time.monotonic() - start
    status_file = work / "status"
    words = status_file.read_text().split() if status_file.is_file() else []
    status = words[0] if words else "ERROR"
    # sby exits 0 only on PASS, so any other exit code with a PASS status is an error.
    if status == "PASS" and proc.returncode != 0:
        status = "ERROR"
    return status, seconds, output


def sby_depth(sby):
    text = sby.read_text()
    mode = re.search(r"^mode\s+(\S+)", text, re.M).group(1)
    depth = re.search(r"^depth\s+(\d+)", text, re.M)
    return mode, depth.group(1) if depth else "-"


# PROOFS
def prove(args):
    build = pathlib.Path(args.build)
    copy_rtl(build / RTL_COPY)
    expected = read_list(pathlib.Path("dv/expected_fail.txt"))
    proofs = sorted(HERE.glob("*.sby"))
    if args.only:
        unknown = sorted(set(args.only) - {p.stem for p in proofs})
        if unknown:
            print(f"error: no such proof: {' '.join(unknown)}")
            return 1
        proofs = [p for p in proofs if p.stem in args.only]
    if not proofs:
        print("error: no proofs found")
        return 1
    # The deepest proofs start first, because they run longest and a late start would leave
    # one of them alone at the end.
    started = sorted(proofs, key=lambda sby: -int(sby_depth(sby)[1].replace("-", "0")))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        staged = {sby: stage_sby(sby, build / RTL_COPY, build / "sby" / sby.name) for sby in proofs}
        runs = {sby: pool.submit(run_sby, staged[sby], build / sby.stem, args.timeout) for sby in started}
    failed = known = 0
    for sby in proofs:
        name = f"formal_{sby.stem}"
        mode, depth = sby_depth(sby)
        status, seconds, output = runs[sby].result()
        (build / f"{sby.stem}.log").write_text(output)
        line = f"{sby.stem}  {mode} depth {depth}  {seconds:.0f} s"
        if status == "PASS":
            note = "  unexpected pass, listed as a known issue" if name in expected else ""
            print(f"PASS {line}{note}")
        elif status == "FAIL" and name in expected:
            known += 1
            print(f"KNOWN {line}: {expected[name]}")
        else:
            failed += 1
            print(f"{status} {line}  [{build / sby.stem}]")
    print(f"{known} known issues")
    print(f"{len(proofs) - failed - known} passed, {failed} failed")
    return 1 if failed else 0


# DELIBERATE TEST BUGS
# Each line of mutants.txt names a mutant, the proof that must catch it, an RTL file and
# a Python regular expression and replacement, separated by tabs.
def mutants(args):
    build = pathlib.Path(args.build) / "mutants"
    table = []
    for line in (HERE / "mutants.txt").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            table.append(line.split("\t"))
    if args.only:
        table = [row for row in table if row[0] in args.only]
    survived = 0
    runs = {}
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
    for name, proof, source, pattern, replacement in table:
        root = build / name
        if root.exists():
            shutil.rmtree(root)
        copy_rtl(root / RTL_COPY)
        target = root / RTL_COPY / source
        text = target.read_text()
        changed, count = re.subn(pattern, replacement.replace("\\n", "\n"), text)
        if count != 1:
            survived += 1
            print(f"ERROR {name}: pattern matched {count} times in {source}")
            continue
        target.write_text(changed)
        sby = stage_sby(HERE / f"{proof}.sby", root / RTL_COPY, root / f"{proof}.sby")
        runs[name] = (proof, root, pool.submit(run_sby, sby, root / "run", args.timeout))
    pool.shutdown(wait=True)
    for name, (proof, root, run) in runs.items():
        status, seconds, output = run.result()
        (root / "run.log").write_text(output)
        if status == "FAIL":
            print(f"KILLED {name} by {proof}  {seconds:.0f} s")
        else:
            survived += 1
            print(f"SURVIVED {name} by {proof}: {status}  {seconds:.0f} s")
    print(f"{len(table) - survived} killed, {survived} not killed")
    return 1 if survived else 0


# JOBS
# Every proof runs one single-threaded solver, so more proofs than allowed cores only
# share the cores and push each proof towards its limit.
def pick_jobs(asked):
    cores = len(os.sched_getaffinity(0))
    if asked is None:
        return cores
    if asked < 1:
        raise ValueError(f"--jobs must be at least 1, not {asked}")
    if asked > cores:
        print(f"note: {asked} jobs asked, more than the cores allowed ({cores}), so {cores} run at a time")
        return cores
    return asked


def main():
    if shutil.which("sby") is None:
        print("error: sby is not on PATH, no proof can run")
        return 1
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["prove", "mutants"])
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--jobs", type=int)
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()
    try:
        args.jobs = pick_jobs(args.jobs)
    except ValueError as error:
        print(f"error: {error}")
        return 1
    print(f"{args.jobs} at a time")
    return prove(args) if args.command == "prove" else mutants(args)


if __name__ == "__main__":
    sys.exit(main())
