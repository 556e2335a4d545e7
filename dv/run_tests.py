#!/usr/bin/env python3
"""Build every testbench once per build and run the test lists in parallel."""
import argparse
import concurrent.futures
import fcntl
import fnmatch
import glob
import os
import shutil
import subprocess
import sys
import time

REPO = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
ROOT = REPO
SIM = os.environ.get("VERILATOR", "verilator")


PREPARES = {}
CXX_OPTS = {}


def read_list(path, bench):
    runs = []
    for line in open(path):
        line = line.split("#", 1)[0].strip()
        if line.startswith("prepare "):
            PREPARES.setdefault(bench, []).append(line.split()[1:])
        elif line.startswith("cxxopt "):
            CXX_OPTS[bench] = line.split()[1]
        elif line:
            fields = line.split()
            runs.append((fields[0], fields[1], fields[2:]))
    return runs


def benches(lists):
    found = []
    for path in sorted(glob.glob(os.path.join(ROOT, "dv/unit/*", lists))):
        unit = os.path.basename(os.path.dirname(path))
        sources = sorted(glob.glob(os.path.join(os.path.dirname(path), "*.sv")))
        found.append((unit, "tb_" + unit, sources, read_list(path, unit)))
    # Packages first, the harness last
    top_dir = os.path.join(ROOT, "dv/top")
    packages = sorted(glob.glob(os.path.join(top_dir, "gbl_*_pkg.sv")),
                      key=lambda path: (not path.endswith("gbl_ref_pkg.sv"), path))
    top_sources = packages + [os.path.join(top_dir, "tb_alloc_trace.sv"),
                              os.path.join(top_dir, "tb_top.sv")]
    for path in sorted(glob.glob(os.path.join(top_dir, lists))):
        found.append(("top", "tb_top", top_sources, read_list(path, "top")))
    merged = {}
    for bench, top, sources, runs in found:
        if bench in merged:
            merged[bench][2].extend(runs)
        else:
            merged[bench] = [top, sources, list(runs)]

    # A test listed again with other plusargs gets a numbered label
    for bench, entry in merged.items():
        seen = {}
        labelled = []
        for build_name, test, args in entry[2]:
            count = seen.get((build_name, test), 0)
            seen[(build_name, test)] = count + 1
            label = test if count == 0 else f"{test}.{count}"
            labelled.append((build_name, test, args, label))
        entry[2] = labelled
    return merged


def known_failures():
    known = {}
    path = os.path.join(ROOT, "dv/known_failures.txt")
    if os.path.exists(path):
        for line in open(path):
            line = line.split("#", 1)[0].strip()
            if line:
                bench, build, test, reason = line.split(None, 3)
                known[(bench, build, test)] = reason
    return known


def compiler_cache():
    """Share compiled objects between builds and trees when ccache is present."""
    env = dict(os.environ)
    if shutil.which("ccache"):
        env.setdefault("OBJCACHE", "ccache")
        env.setdefault("CCACHE_DIR", os.path.join(REPO, "build/ccache"))
        # The generated sources use a precompiled header, which ccache takes
        # only with these relaxations
        env.setdefault("CCACHE_SLOPPINESS",
                       "pch_defines,time_macros,include_file_mtime,include_file_ctime")
    return env


def build_slot():
    """Hold one of a few machine-wide slots while a top-level bench compiles.

    Each top-level compile takes several gigabytes, and runs started side by side
    from other trees would otherwise push the machine into swap.
    """
    memory = os.sysconf("SC_PAGE_SIZE") * os.sysconf("SC_PHYS_PAGES")
    slots = max(1, int(os.environ.get("GBL_BUILD_SLOTS", memory // (8 << 30))))
    while True:
        for slot in range(slots):
            handle = open(os.path.join("/tmp", f"gbl_build_slot_{slot}.lock"), "w")
            try:
                fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
                return handle
            except OSError:
                handle.close()
        time.sleep(5)


def call(cmd, log, timeout=None, env=None):
    """Run cmd with its output in log; return its exit code, or "timeout", and its CPU seconds."""
    with open(log, "w") as handle:
        process = subprocess.Popen(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, env=env)
    deadline = time.time() + timeout if timeout else None
    # wait4 gives the user and system time of the process and of all it waited for
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            code = os.waitstatus_to_exitcode(status)
            break
        if deadline and time.time() > deadline:
            process.kill()
            pid, status, usage = os.wait4(process.pid, 0)
            code = "timeout"
            break
        time.sleep(0.2)
    process.returncode = code
    return code, usage.ru_utime + usage.ru_stime


def build(bench, top, sources, build_name, out_dir, coverage, subset=None, cxx_opt=None):
    mdir = os.path.join(out_dir, f"{bench}_{build_name}")
    # Paths from the tree, as the builds run there, so that the generated code
    # of a mutant's copy names the same files and its unchanged objects come
    # from the compiler cache
    sources = [os.path.relpath(path, ROOT) for path in sources]
    cmd = [SIM, "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
           "-Wno-style", "-j", "4", "-O2", "--x-assign", "unique", "--x-initial", "unique",
           "-f", f"rtl/gbl_{build_name}.f", "-f", "rtl/gbl_chk.f",
           "-Idv/top", "-I" + os.path.dirname(sources[0]),
           *sources, "--top-module", top, "-Mdir", mdir, "-o", "sim"]
    if coverage:
        cmd += ["--coverage-line", "--coverage-user", os.path.join(REPO, "dv/tb_coverage.vlt")]
    # A subset build holds only the named tests; the bench leaves the others out
    if subset is not None:
        os.makedirs(mdir, exist_ok=True)
        with open(os.path.join(mdir, "tb_only.svh"), "w") as handle:
            handle.write("// Tests of this build, written by dv/run_tests.py\n")
            for test in sorted(subset):
                handle.write(f"`GBL_TB_RUN({test})\n")
        cmd += ["+define+GBL_TB_ONLY", "-I" + mdir]
    # -O1 compiles the generated code in about 60 % of the time of the -Os that
    # Verilator picks, and the top-level runs are faster with it too
    cxx_opt = cxx_opt or CXX_OPTS.get(bench)
    if cxx_opt:
        cmd += ["-MAKEFLAGS", f"OPT_FAST={cxx_opt} OPT_SLOW={cxx_opt} OPT_GLOBAL={cxx_opt}"]
    else:
        cmd += ["-MAKEFLAGS", "OPT_FAST=-O1 OPT_GLOBAL=-O1"]
    log = os.path.join(out_dir, f"build_{bench}_{build_name}.log")
    slot = build_slot() if bench == "top" else None
    started = time.time()
    try:
        code, cpu = call(cmd, log, env=compiler_cache())
    finally:
        if slot:
            slot.close()
    return code == 0, os.path.join(mdir, "sim"), log, time.time() - started, cpu


def run(binary, bench, build_name, test, label, args, out_dir, timeout, seed):
    log = os.path.join(out_dir, "logs", f"{bench}_{build_name}_{label}.log")
    coverage = os.path.join(out_dir, "coverage", f"{bench}_{build_name}_{label}.dat")
    cmd = [binary, f"+TEST={test}", f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
           f"+verilator+coverage+file+{coverage}", f"+BUILD_DIR={out_dir}", *args]
    started = time.time()
    code, cpu = call(cmd, log, timeout=timeout)
    text = open(log, errors="replace").read()
    passed = code == 0 and "TEST PASSED" in text
    return passed, code, time.time() - started, log, cpu


def main():
    global ROOT
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=os.path.join(REPO, "build/sim"))
    parser.add_argument("--bench", action="append", help="only these benches")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=2400)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and cover-point coverage")
    parser.add_argument("--coverage-check", action="store_true",
                        help="build with coverage, then check the merged data with dv/coverage.py; "
                             "the check counts as one more test in the closing count")
    parser.add_argument("--root", default=REPO, help="tree holding rtl/ and dv/")
    parser.add_argument("--only", action="append", help="bench:build:test")
    parser.add_argument("--lists", default="tests*.list",
                        help="lists to read, a pattern in dv/top and in each dv/unit folder")
    parser.add_argument("--subset", action="store_true",
                        help="build each bench with only the selected tests in it")
    parser.add_argument("--cxx-opt", help="C++ optimization flag for the builds, such as -O0")
    options = parser.parse_args()
    started = time.time()
    ROOT = os.path.abspath(options.root)
    # Builds and runs work in ROOT, so a relative output folder is taken from here
    options.out = os.path.abspath(options.out)
    options.coverage = options.coverage or options.coverage_check
    # Data and logs of an earlier run must not count towards this run's check
    if options.coverage_check:
        for stale in ("logs", "coverage"):
            shutil.rmtree(os.path.join(options.out, stale), ignore_errors=True)
    os.makedirs(os.path.join(options.out, "logs"), exist_ok=True)
    os.makedirs(os.path.join(options.out, "coverage"), exist_ok=True)

    plan = benches(options.lists)
    if options.bench:
        plan = {name: plan[name] for name in options.bench if name in plan}
    if options.only:
        wanted = [tuple(item.split(":")) for item in options.only]

        def chosen(bench, run_item):
            return any(bench == want[0] and run_item[0] == want[1]
                       and fnmatch.fnmatchcase(run_item[3], want[2]) for want in wanted)

        plan = {bench: [top, sources, [run_item for run_item in runs if chosen(bench, run_item)]]
                for bench, (top, sources, runs) in plan.items()}
        plan = {bench: entry for bench, entry in plan.items() if entry[2]}
    known = known_failures()

    # Input files that some benches generate first
    for command in [item for bench in plan for item in PREPARES.get(bench, [])]:
        status = subprocess.run(command, cwd=ROOT)
        if status.returncode != 0:
            print(f"PREPARE FAILED: {' '.join(command)}")
            print(f"0 passed, 1 failed")
            return 1

    # Each bench and build is compiled once, and its runs start as soon as its
    # compile is done, so the long top-level compiles overlap the unit runs.
    # Top-level compiles go first because they take longest.
    targets = sorted({(bench, run_item[0]) for bench, (_, _, runs) in plan.items()
                      for run_item in runs}, key=lambda target: (target[0] != "top", target))
    failed, passed, known_hits, fixed = [], [], [], []
    builders = concurrent.futures.ThreadPoolExecutor(max(1, options.jobs // 2))
    runners = concurrent.futures.ThreadPoolExecutor(options.jobs)
    def subset(bench, build_name):
        if not options.subset:
            return None
        return {test for run_build, test, _, _ in plan[bench][2] if run_build == build_name}

    builds = {builders.submit(build, bench, plan[bench][0], plan[bench][1], build_name,
                              options.out, options.coverage, subset(bench, build_name),
                              options.cxx_opt): (bench, build_name)
              for bench, build_name in targets}
    running = {}
    cpu = {"builds": 0.0, "runs": 0.0}
    for job in concurrent.futures.as_completed(builds):
        bench, build_name = builds[job]
        ok, binary, log, seconds, build_cpu = job.result()
        cpu["builds"] += build_cpu
        if not ok:
            print(f"BUILD FAILED {bench} {build_name}: see {log}", flush=True)
        else:
            print(f"BUILT {bench} {build_name} ({seconds:.0f} s, {build_cpu:.0f} CPU-s)", flush=True)
        for run_build, test, args, label in plan[bench][2]:
            if run_build != build_name:
                continue
            key = (bench, build_name, label)
            if not ok:
                failed.append((key, "build failed"))
                continue
            running[runners.submit(run, binary, bench, build_name, test, label, args,
                                   options.out, options.timeout, options.seed)] = key
    builders.shutdown()

    for job in concurrent.futures.as_completed(running):
        key = running[job]
        ok, code, seconds, log, run_cpu = job.result()
        cpu["runs"] += run_cpu
        name = " ".join(key)
        if ok:
            passed.append(key)
            if key in known:
                fixed.append(key)
            print(f"PASS {name} ({seconds:.0f} s, {run_cpu:.0f} CPU-s)", flush=True)
        elif key in known:
            known_hits.append(key)
            print(f"KNOWN FAILURE {name}: {known[key]} (exit {code}, {log})", flush=True)
        else:
            failed.append((key, f"exit {code}, {log}"))
            print(f"FAIL {name} (exit {code}, {run_cpu:.0f} CPU-s, {log})", flush=True)
    runners.shutdown()

    # Figures measured against the targets, as the tests printed them
    measured = []
    ran = set(passed) | {key for key, _ in failed} | set(known_hits)
    reported = (("top", "small", "rate"), ("top", "large", "lookup_latency"),
                ("top", "small", "lookup_failover"), ("top", "small", "route_update_rate"),
                ("top", "large", "route_update_rate"), ("top", "large", "group_remove_bound"),
                ("top", "small", "group_raw_progress"), ("top", "small", "long_capacity"),
                ("top", "large", "long_capacity"), ("top", "small", "route_rate_dense"),
                ("top", "large", "route_rate_dense"), ("top", "small", "route_rate_full_node"),
                ("top", "large", "route_rate_full_node"))
    for key in reported:
        if key not in ran:
            continue
        log = os.path.join(options.out, "logs", "_".join(key) + ".log")
        if os.path.exists(log):
            for line in open(log, errors="replace"):
                if line.startswith(("RATE ", "LATENCY ", "FAILOVER ", "UPDATES ", "BOUND ",
                                    "CAPACITY ")) \
                        and line not in measured:
                    measured.append(line)
    for line in measured:
        print("measured " + line.rstrip())

    # The coverage check is one more test, so a miss fails the stage and the count
    if options.coverage_check and (passed or failed or known_hits):
        report = os.path.join(options.out, "coverage_report.txt")
        code, cpu["coverage check"] = call([sys.executable, os.path.join(REPO, "dv/coverage.py"),
                                            options.out], report)
        lines = open(report, errors="replace").read().splitlines()
        # Per-file rows stay in the report; totals, misses and the verdict are printed
        start = next((index for index, text in enumerate(lines) if text.startswith("total ")), 0)
        for text in lines[start:]:
            print(f"coverage: {text}")
        key = ("coverage", "check")
        if code == 0:
            passed.append(key)
            print(f"PASS coverage check ({report})")
        else:
            verdict = lines[-1] if lines else f"dv/coverage.py exited {code}"
            verdict = verdict.removeprefix("coverage check failed: ")
            failed.append((key, f"{verdict}, see {report}"))
            print(f"FAIL coverage check: {verdict}")

    for key, why in failed:
        print(f"failed: {' '.join(key)}: {why}")
    for key in fixed:
        print(f"listed as a known failure but passed: {' '.join(key)}")
    if known_hits:
        print(f"{len(known_hits)} known failures ran and failed as listed in dv/known_failures.txt")
    if not passed and not failed and not known_hits:
        print("no test matched the selection")
        print("0 passed, 1 failed")
        return 1
    print(f"test stage wall time {time.time() - started:.0f} s, CPU time "
          + ", ".join(f"{part} {seconds:.0f} s" for part, seconds in cpu.items()))
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
