#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import threading
import time

BUILD_TIMEOUT = int(os.environ.get("BUILD_TIMEOUT", "1200"))
RUN_TIMEOUT = int(os.environ.get("RUN_TIMEOUT", "300"))


def shell(command, log, timeout):
    with open(log, "w") as out:
        out.write(f"$ {command}\n")
        out.flush()
        process = subprocess.Popen(command, shell=True, stdout=out, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # Kill the whole group, because the shell leaves the simulator running.
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout"


def expand(template, **fields):
    for key, value in fields.items():
        template = template.replace("{" + key + "}", str(value))
    return template


def build(top, files, folder, jobs, runtime=None, commands=None):
    folder.mkdir(parents=True, exist_ok=True)
    if not pathlib.Path(files).is_file():
        (folder / "build.log").write_text(f"missing file list {files}\n")
        return "build", folder / "build.log"
    obj = folder / "obj"
    flags = [os.environ.get(f"SIM_CXX_OPT_{top}", os.environ.get("SIM_CXX_OPT", ""))]
    if runtime:
        # The simulator's runtime objects are copied from an earlier build with the same
        # flags. make is told they are current, because the bench's own makefile is newer
        # and would have them compiled again.
        obj.mkdir(parents=True, exist_ok=True)
        for source in runtime:
            shutil.copyfile(source, obj / source.name)
            flags.append(f"-o {source.name}")
    command = expand((commands or os.environ)["SIM_BUILD"], files=files, top=top, obj=obj, jobs=jobs,
                     makeflags=" ".join(flags))
    status = shell(command, folder / "build.log", BUILD_TIMEOUT)
    if status == "timeout":
        return "timeout", folder / "build.log"
    return ("ok" if status == 0 else "build"), folder / "build.log"


def run(name, top, files, obj, folder, args, commands=None):
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "coverage.dat").unlink(missing_ok=True)
    words = args.split()
    seed = os.environ.get("SEED") or "1"
    for word in words:
        if word.startswith("+sim_seed="):
            seed = word.split("=", 1)[1]
        if word.startswith("+test="):
            name = word.split("=", 1)[1]
    args = " ".join(word for word in words if not word.startswith("+sim_seed="))
    command = expand((commands or os.environ)["SIM_RUN"], files=files, top=top, obj=obj, run=folder, args=args,
                     seed=seed)
    log = folder / "run.log"
    status = shell(command, log, RUN_TIMEOUT)
    if status == "timeout":
        return "timeout", log
    passed = any(line.strip() == f"PASS {name}" for line in log.read_text(errors="replace").splitlines())
    return ("pass" if status == 0 and passed else "fail"), log


class Runtime:
    # The first bench that builds hands its runtime objects to the benches built after it.
    def __init__(self, folder):
        self.folder = folder
        self.objects = None
        self.lock = threading.Lock()

    def publish(self, obj):
        with self.lock:
            if self.objects is not None:
                return
            found = sorted(obj.glob("verilated*.o"))
            if not found:
                return
            shutil.rmtree(self.folder, ignore_errors=True)
            self.folder.mkdir(parents=True)
            for source in found:
                shutil.copyfile(source, self.folder / source.name)
            self.objects = [self.folder / source.name for source in found]

    def build(self, top, files, folder, jobs, commands=None):
        state, log = build(top, files, folder, jobs, self.objects, commands)
        if state == "ok":
            self.publish(folder / "obj")
        return state, log


def unit_test(name, root, jobs, runtime):
    # The build is timed and printed on its own, so the test's time is that of its run.
    files = f"dv/unit/{name}/files.f"
    top = f"tb_{name}"
    state, log, seconds = timed(runtime.build, top, files, root / "unit" / name, jobs)
    print(f"{top} build {state} in {seconds:.0f} s", flush=True)
    if state != "ok":
        return state, log, 0.0
    return timed(run, top, top, files, root / "unit" / name / "obj", root / "unit" / name, "")


def script(name, command, folder):
    folder.mkdir(parents=True, exist_ok=True)
    log = folder / "run.log"
    status = shell(command, log, RUN_TIMEOUT)
    if status == "timeout":
        return "timeout", log
    passed = any(line.strip() == f"PASS {name}" for line in log.read_text(errors="replace").splitlines())
    return ("pass" if status == 0 and passed else "fail"), log


def timed(function, *args):
    start = time.monotonic()
    state, log = function(*args)
    return state, log, time.monotonic() - start


def read_list(path):
    if not path.is_file():
        sys.exit(f"error: cannot read {path}")
    entries = {}
    for line in path.read_text().splitlines():
        words = line.split(None, 1)
        if words and not words[0].startswith("#"):
            entries[words[0]] = words[1].strip() if len(words) > 1 else ""
    return entries


def seeded(tests, count):
    # Seed k of a test listed with +seed=B is B * 1000 + k. It drives both the generator
    # and the simulator's initial state, so the run name alone repeats a failure.
    runs = {}
    for name, args in tests.items():
        words = args.split()
        base = next((int(word.split("=", 1)[1]) for word in words if word.startswith("+seed=")), 1)
        words = [word for word in words if not word.startswith(("+seed=", "+sim_seed="))]
        for k in range(1, count + 1):
            seed = base * 1000 + k
            runs[f"{name}_s{seed}"] = (name, seed, " ".join(words + [f"+seed={seed}", f"+sim_seed={seed}"]))
    return runs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--results")
    parser.add_argument("--litmus-list", default="dv/tests/litmus.txt")
    parser.add_argument("--litmus-only", action="store_true", help="run only the litmus list")
    parser.add_argument("--seeds", type=int, default=0,
                        help="run each top-level test on this many derived seeds, and fail on any failing seed")
    options = parser.parse_args()
    root = pathlib.Path(options.build)
    root.mkdir(parents=True, exist_ok=True)
    jobs = int(os.environ.get("JOBS") or os.cpu_count())

    # DISCOVERY
    units = [p.name for p in sorted(pathlib.Path("dv/unit").glob("*")) if (p / f"tb_{p.name}.sv").is_file()]
    tops = read_list(pathlib.Path("dv/tests/list.txt"))
    litmus = read_list(pathlib.Path(options.litmus_list))
    scripts = read_list(pathlib.Path("dv/tests/scripts.txt"))
    if options.litmus_only:
        units, tops, scripts = [], {}, {}
    if options.only:
        units = [u for u in units if f"tb_{u}" in options.only]
        tops = {t: a for t, a in tops.items() if t in options.only}
        litmus = {t: a for t, a in litmus.items() if t in options.only}
        scripts = {t: a for t, a in scripts.items() if t in options.only}
        unknown = set(options.only) - {f"tb_{u}" for u in units} - set(tops) - set(litmus) - set(scripts)
        if unknown:
            print(f"error: no such test: {' '.join(sorted(unknown))}")
            return 1
    if not units and not tops and not litmus and not scripts:
        print("error: no tests found")
        return 1
    if not 0 <= options.seeds < 1000:
        print("error: --seeds takes 0 to 999")
        return 1
    runs = seeded(tops, options.seeds) if options.seeds else {}
    if runs:
        tops = {name: args for name, (_, _, args) in runs.items()}

    # BUILD AND RUN
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        benches = [("tb_top", "dv/tb/files.f", root / "top", tops),
                   ("tb_litmus", "dv/litmus/files.f", root / "litmus", litmus)]
        runtime = Runtime(root / "runtime")
        builds = {top: pool.submit(timed, runtime.build, top, files, folder, jobs)
                  for top, files, folder, tests in benches if tests}
        pending = {pool.submit(unit_test, u, root, 2, runtime): f"tb_{u}" for u in units}
        pending.update({pool.submit(timed, script, name, command, root / "scripts" / name): name
                        for name, command in scripts.items()})
        for top, files, folder, tests in benches:
            if top not in builds:
                continue
            state, log, seconds = builds[top].result()
            print(f"{top} build {state} in {seconds:.0f} s", flush=True)
            for name, args in tests.items():
                if state == "ok":
                    pending[pool.submit(timed, run, name, top, files, folder / "obj", folder / name, args)] = name
                else:
                    results[name] = (state, log, 0.0)
        for future in concurrent.futures.as_completed(pending):
            results[pending[future]] = future.result()

    # REPORT
    expected = read_list(pathlib.Path("dv/expected_fail.txt"))
    passed = failed = known = 0
    order = [f"tb_{u}" for u in units] + list(tops) + list(scripts) + list(litmus)
    for name in order:
        state, log, seconds = results[name]
        if state == "pass":
            passed += 1
            note = "  unexpected pass, listed as a known issue" if name in expected else ""
            print(f"PASS {name}  {seconds:.0f} s{note}")
        elif name in expected and state == "fail":
            known += 1
            print(f"KNOWN {name}  {state}: {expected[name]}  [{log}]")
        else:
            failed += 1
            print(f"FAIL {name}  {state}  {seconds:.0f} s  [{log}]")
    for name in sorted(set(expected) - set(order)):
        if not options.only:
            print(f"note: known-issue entry {name} names no test")
    # SEED SUMMARY
    # A known issue still counts here, because the regression is only clean when every seed passes.
    seed_failures = 0
    for test in dict.fromkeys(test for test, _, _ in runs.values()):
        seeds = [(seed, name) for name, (owner, seed, _) in runs.items() if owner == test]
        failing = [f"{seed}{' (known)' if name in expected else ''}" for seed, name in seeds
                   if results[name][0] != "pass"]
        seed_failures += len(failing)
        print(f"{test}: {len(seeds) - len(failing)} of {len(seeds)} seeds passed"
              + (f", failing seeds {' '.join(failing)}" if failing else ""))
    if options.results:
        with open(options.results, "w") as out:
            for name in order:
                out.write(f"{name}\t{results[name][0]}\t{results[name][1]}\n")
    print(f"{known} known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or seed_failures else 0


if __name__ == "__main__":
    sys.exit(main())
