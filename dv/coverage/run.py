#!/usr/bin/env python3
"""Every listed test under Verilator, merged line and branch coverage of the RTL.

usage: run.py BUILD_DIR SEED [TEST]

With TEST, only that test runs, from the same build, and no coverage report is made.
"""

import concurrent.futures
import os
import pathlib
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time

HERE = pathlib.Path(__file__).resolve().parent
LISTS = "dv/tests"
KNOWN_FAILURES = pathlib.Path("dv/tests/known_failures.txt")
EXCLUSIONS = HERE / "exclusions.txt"
COVER_SOURCE = pathlib.Path("dv/tb/bmcr_tb_cover.sv")
CONFIG = HERE / "bmcr_cover.vlt"
RTL_LIST = "rtl/bmcr.f"

# tests that start first when they have no recorded CPU time, since the run cannot end
# before them
LONG_TESTS = HERE / "long_first.txt"

# simulated length and CPU time of every test in an earlier run, written by this script
RUN_TIMES = HERE / "run_times.txt"

# A test may use CPU_MARGIN times the CPU time per simulated microsecond of the slowest test of
# its testbench in RUN_TIMES, over its own recorded length, plus CPU_BASE seconds. A test that
# has no recorded length gets DEFAULT_CPU_LIMIT. The wall-clock limit is WALL_FACTOR times the
# CPU limit, for a machine whose cores are shared.
CPU_MARGIN = 3.0
CPU_BASE = 60.0
DEFAULT_CPU_LIMIT = 900.0
WALL_FACTOR = 4.0

VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--timescale", "1ns/1ps",
    "--x-assign", "unique", "--x-initial", "unique",
    "-fno-dedup", "--unroll-stmts", "100",
    "--output-split", "20000", "--output-split-cfuncs", "2000",
]

# The top-level testbench waits on delays computed at run time, so Verilator assumes any of
# them can be #0 and evaluates the whole design in its active region, iterating it with the
# testbench's processes. None of those delays is zero, so that model is built without #0
# scheduling, and the build adds a check that stops the test should a #0 ever be taken.
MODEL_FLAGS = {
    "bmcr_tb": ["--no-sched-zero-delay"],
}
NO_ZERO_DELAY = "--no-sched-zero-delay"
INACTIVE_CHECK = re.compile(
    r"(__VinactExecute = vlSelfRef\.__VdlySched\.awaitingZeroDelay\(\);)")
ZERO_DELAY_TAKEN = "a #0 delay was taken in a model built without #0 scheduling"
INACTIVE_STOP = (r"\1\n    if (VL_UNLIKELY(__VinactExecute)) "
                 r'VL_FATAL_MT(__FILE__, __LINE__, "", "' + ZERO_DELAY_TAKEN + r'");')

# The scheduler's functions run every time step and are compiled optimized. A large file
# without them holds test bodies that run once, and compiling those optimized took most of
# the build, so they are compiled at -O0.
OPT_FAST = "-O2"
OPT_COLD = "-O0"
COLD_BYTES = 1_000_000
HOT_FUNCTION = re.compile(r"^void \w+___024root___(act|nba|ico|eval|trigger)", re.M)

# Verilator asks the context for the assertion control of every concurrent assertion and
# cover property each time it is evaluated, which took a fifth of the top-level run time. No
# source changes the control at run time, so each call site keeps the first answer. A model
# that does change it is left as generated.
ASSERT_CONTROL = re.compile(r"(vlSymsp->_vm_contextp__)->assertCtlGet\(")
RUN_TIME_CONTROL = re.compile(r"assertOnSet\(|assertOnClear\(|->assertCtl\(")
CACHED_CONTROL = """
#define BMCR_ASSERT_CTL(context, ...) \\
    ([&]() { static const bool answer = (context)->assertCtlGet(__VA_ARGS__); return answer; }())
"""

# exit status of a model that aborts, and of one stopped at its CPU or wall-clock limit
ABORTED = 128 + signal.SIGABRT
CPU_LIMIT_HIT = 128 + signal.SIGXCPU
WALL_LIMIT_HIT = 128 + signal.SIGKILL

# the simulated time and CPU time in the model's closing report
REPORT_SPEED = re.compile(r"walltime ([0-9.]+) s; speed ([0-9.]+) (s|ms|us|ns|ps|fs)/s")
REPORT_CPU = re.compile(r"Verilator: cpu ([0-9.]+) s on")
TIME_UNITS = {"s": 1e6, "ms": 1e3, "us": 1.0, "ns": 1e-3, "ps": 1e-6, "fs": 1e-9}


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(1)


def read_tests():
    """(name, file list, top, words) of every test in the lists, in list order"""
    lists = sorted(pathlib.Path(LISTS).glob("*.list"))
    if not lists:
        fail(f"no test lists in {LISTS}")
    tests = []
    for path in lists:
        for number, text in enumerate(path.read_text().splitlines(), 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split()
            if len(words) < 3:
                fail(f"{path}:{number}: expected 'name file_list top [words]'")
            tests.append((words[0], words[1], words[2], words[3:]))
    names = [test[0] for test in tests]
    repeated = sorted({name for name in names if names.count(name) > 1})
    if repeated:
        fail(f"tests listed twice: {' '.join(repeated)}")
    return tests


def read_known_failures():
    if not KNOWN_FAILURES.is_file():
        return set()
    known = set()
    for text in KNOWN_FAILURES.read_text().splitlines():
        if text.strip() and not text.startswith("#"):
            known.add(text.split()[0])
    return known


def model_name(file_list, top):
    return file_list.replace("/", "_").replace(".", "_") + "_" + top


def sources(file_list):
    # unit testbenches name their own RTL files, every other one reads the RTL list too
    if file_list.startswith("dv/unit/"):
        return ["-f", file_list]
    return ["-f", RTL_LIST, "-f", file_list]


def verilate(build, file_list, top):
    name = model_name(file_list, top)
    folder = build / "obj" / name
    log = build / "obj" / f"{name}.log"
    command = ["verilator", *VERILATOR_FLAGS, *MODEL_FLAGS.get(top, []), "--top-module", top, "--Mdir", str(folder),
               "-o", f"V{top}", str(CONFIG), *sources(file_list)]
    with open(log, "w") as output:
        status = subprocess.run(command, stdout=output, stderr=subprocess.STDOUT).returncode
    return name, folder, log, status


def cache_assert_control(folder):
    """look up the assertion control of each concurrent assertion once, not every cycle"""
    files = sorted(folder.glob("*.cpp"))
    texts = {path: path.read_text(errors="replace") for path in files}
    if any(RUN_TIME_CONTROL.search(text) for text in texts.values()):
        return 0
    count = 0
    for path, text in texts.items():
        calls = len(ASSERT_CONTROL.findall(text))
        if not calls:
            continue
        text = ASSERT_CONTROL.sub(r"BMCR_ASSERT_CTL(\1, ", text)
        include = text.index("\n", text.index("#include")) + 1
        text = text[:include] + CACHED_CONTROL + text[include:]
        path.write_text(text)
        count += calls
    return count


def check_zero_delay(folder):
    """stop the model at a #0 delay, which its scheduling does not order"""
    for path in sorted(folder.glob("*.cpp")):
        text = path.read_text(errors="replace")
        if INACTIVE_CHECK.search(text):
            path.write_text(INACTIVE_CHECK.sub(INACTIVE_STOP, text, count=1))
            return True
    return False


def write_makefile(folder, top):
    """a makefile over Verilator's own that compiles the large cold files at -O0"""
    cold = []
    for path in sorted(folder.glob(f"V{top}___024root__*.cpp")):
        if "__Slow" in path.name or path.stat().st_size < COLD_BYTES:
            continue
        if not HOT_FUNCTION.search(path.read_text(errors="replace")):
            cold.append(path.stem)
    # the cold files take the precompiled header of the slow files, built at the same level
    lines = [f"include V{top}.mk"]
    for stem in cold:
        lines.append(f"{stem}.o: override OPT_FAST = {OPT_COLD}")
        lines.append(f"{stem}.o: override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)")
        lines.append(f"{stem}.o: V{top}__pch.h.slow.gch")
    (folder / "build.mk").write_text("\n".join(lines) + "\n")
    return len(cold)


def build_models(build, models, jobs):
    """verilate every model at once, then compile them all under one make"""
    (build / "obj").mkdir(parents=True, exist_ok=True)
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(models))) as pool:
        done = list(pool.map(lambda model: verilate(build, *model), models))
    for (file_list, top), (name, folder, log, status) in zip(models, done):
        if status != 0:
            print(pathlib.Path(log).read_text()[-3000:], file=sys.stderr)
            fail(f"Verilator failed on {top} from {file_list}, log {log}")
        cached = cache_assert_control(folder)
        if NO_ZERO_DELAY in MODEL_FLAGS.get(top, []) and not check_zero_delay(folder):
            fail(f"no inactive region found in the model of {top} to guard against #0")
        cold = write_makefile(folder, top)
        print(f"verilated {top} from {file_list} ({cold} files at {OPT_COLD}, "
              f"{cached} assertion control lookups cached)")
    print(f"verilated {len(models)} models in {time.time() - start:.0f} s")

    # one make over every model shares one job server
    rules = ["all: " + " ".join(name for name, *_ in done)]
    for (file_list, top), (name, folder, *_rest) in zip(models, done):
        rules.append(f"{name}:\n\t+$(MAKE) -C {folder} -f build.mk V{top} "
                     f"OPT_FAST={OPT_FAST} OPT_SLOW={OPT_COLD} OPT_GLOBAL={OPT_FAST}")
    rules.append(".PHONY: " + " ".join(name for name, *_ in done))
    (build / "obj" / "models.mk").write_text("\n".join(rules) + "\n")
    log = build / "obj" / "make.log"
    with open(log, "w") as output:
        status = subprocess.run(["make", "-j", str(jobs), "-f", str(build / "obj" / "models.mk")],
                                stdout=output, stderr=subprocess.STDOUT).returncode
    if status != 0:
        print(log.read_text()[-3000:], file=sys.stderr)
        fail(f"compiling the models failed, log {log}")
    print(f"built {len(models)} models in {time.time() - start:.0f} s")
    return {model: folder / f"V{model[1]}" for model, (_n, folder, *_r) in zip(models, done)}


def run_test(build, seed, model, test, cpu_limit):
    """(name, result, status, seconds, cpu, simulated us, log); result is pass, fail, timeout
    or crash"""
    name, _file_list, _top, words = test
    out = build / "runs" / name
    shutil.rmtree(out, ignore_errors=True)
    out.mkdir(parents=True)
    log = out / "sim.log"
    post = None
    args = []
    for word in words:
        if word.startswith("post="):
            post = word[len("post="):]
        elif word == "state=random":
            # every flop of the design starts from a random value
            args.append("+verilator+rand+reset+2")
        else:
            args.append(word)
    command = [str(model), f"+verilator+seed+{seed}",
               "+verilator+error+limit+100", f"+verilator+coverage+file+{out / 'coverage.dat'}",
               f"+SEED={seed}", f"+TEST={name}", f"+OUTDIR={out}", *args]
    limit = int(cpu_limit) + 1

    def limit_cpu():
        resource.setrlimit(resource.RLIMIT_CPU, (limit, limit + 5))

    start = time.time()
    with open(log, "w") as output:
        process = subprocess.Popen(command, stdout=output, stderr=subprocess.STDOUT,
                                   preexec_fn=limit_cpu)
        timer = threading.Timer(cpu_limit * WALL_FACTOR, process.kill)
        timer.start()
        _pid, wait_status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(wait_status)
        status = process.returncode if process.returncode >= 0 else 128 - process.returncode
        cpu = usage.ru_utime + usage.ru_stime
        if status == 0 and post:
            output.flush()
            status = subprocess.run(["python3", post, str(out), name], stdout=output,
                                    stderr=subprocess.STDOUT).returncode
    seconds = time.time() - start
    text = log.read_text(errors="replace")
    if status in (CPU_LIMIT_HIT, WALL_LIMIT_HIT):
        result = "timeout"
    elif ZERO_DELAY_TAKEN in text:
        result = "crash"
    elif status > 128 and not stopped_by_design(status, text):
        result = "crash"
    elif status == 0 and re.search(rf"^PASS {re.escape(name)}$", text, re.M) and \
            (out / "coverage.dat").is_file():
        result = "pass"
    else:
        result = "fail"
    return name, result, status, seconds, cpu, simulated_us(text), log


def simulated_us(text):
    """the simulated time from the model's closing report, or None without one"""
    match = REPORT_SPEED.search(text)
    if not match:
        return None
    return float(match.group(1)) * float(match.group(2)) * TIME_UNITS[match.group(3)]


def read_run_times():
    """{name: (top, simulated us, cpu s)} of the recorded run"""
    times = {}
    if not RUN_TIMES.is_file():
        fail(f"{RUN_TIMES} is missing")
    for number, text in enumerate(RUN_TIMES.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        words = text.split()
        try:
            times[words[0]] = (words[1], float(words[2]), float(words[3]))
        except (IndexError, ValueError):
            fail(f"{RUN_TIMES}:{number}: expected 'name top simulated_us cpu_s'")
    return times


def cpu_limits(tests, times):
    """the CPU limit of each test from its recorded simulated length"""
    rate = {}
    for top, simulated, cpu in times.values():
        if simulated > 0:
            rate[top] = max(rate.get(top, 0.0), cpu / simulated)
    limits = {}
    for name, _file_list, top, _words in tests:
        if name in times and top in rate:
            limits[name] = CPU_BASE + CPU_MARGIN * rate[top] * times[name][1]
        else:
            limits[name] = DEFAULT_CPU_LIMIT
    return limits


def write_run_times(build, tests, results):
    """the table of this run, in the form of RUN_TIMES"""
    top_of = {test[0]: test[2] for test in tests}
    lines = [f"# simulated length and CPU time of each test that ran to its end in make coverage",
             f"# (written by {pathlib.Path(__file__).name} as {build.name}/run_times.txt)",
             "# name top simulated_us cpu_s"]
    for name, result, _status, _seconds, cpu, simulated, _log in sorted(results):
        if simulated is not None and result in ("pass", "fail"):
            lines.append(f"{name} {top_of[name]} {simulated:.1f} {cpu:.1f}")
    (build / "run_times.txt").write_text("\n".join(lines) + "\n")


def stopped_by_design(status, text):
    """an assertion, $fatal or $stop ends the model with an abort after its own message"""
    return status == ABORTED and re.search(r"^%(Error|Fatal)\b", text, re.M) is not None and \
        re.search(r"^Aborting\.\.\.$", text, re.M) is not None


def order(tests, times):
    """the tests that took the most CPU time in the recorded run first, then those named in
    LONG_TESTS, then the list order"""
    first = []
    if LONG_TESTS.is_file():
        first = [text.split()[0] for text in LONG_TESTS.read_text().splitlines()
                 if text.strip() and not text.startswith("#")]
    rank = {name: index for index, name in enumerate(first)}
    return sorted(tests, key=lambda test: (-times.get(test[0], ("", 0.0, 0.0))[2],
                                           rank.get(test[0], len(rank))))


def main():
    if len(sys.argv) not in (3, 4):
        fail("usage: run.py BUILD_DIR SEED [TEST[,TEST...]]")
    sys.stdout.reconfigure(line_buffering=True)
    build = pathlib.Path(sys.argv[1]).resolve()
    seed = sys.argv[2]
    only = sys.argv[3] if len(sys.argv) == 4 else ""
    jobs = int(os.environ.get("COV_JOBS") or os.cpu_count() or 1)
    for tool in ("verilator", "verilator_coverage", "make"):
        if shutil.which(tool) is None:
            fail(f"{tool} is not on PATH")
    started = time.time()

    tests = read_tests()
    if only:
        names = only.split(",")
        for name in names:
            if not any(test[0] == name for test in tests):
                fail(f"no test named '{name}'")
        tests = [test for test in tests if test[0] in names]
    known = read_known_failures()
    times = read_run_times()
    limits = cpu_limits(tests, times)
    unrecorded = [test[0] for test in tests if test[0] not in times]
    if unrecorded:
        print(f"no recorded length, so a CPU limit of {DEFAULT_CPU_LIMIT:.0f} s: "
              f"{' '.join(unrecorded)}")
    models = sorted({(test[1], test[2]) for test in tests})
    binaries = build_models(build, models, jobs)
    built = time.time()

    (build / "runs").mkdir(parents=True, exist_ok=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_test, build, seed, binaries[(test[1], test[2])], test,
                               limits[test[0]])
                   for test in order(tests, times)]
        for future in concurrent.futures.as_completed(futures):
            name, result, status, seconds, cpu, simulated, log = future.result()
            results.append((name, result, status, seconds, cpu, simulated, log))
            length = "no report" if simulated is None else f"{simulated:.0f} us simulated"
            print(f"{result} {name} ({seconds:.0f} s, {cpu:.0f} CPU s of {limits[name]:.0f}, "
                  f"{length})", flush=True)
    results.sort()
    with open(build / "results.txt", "w") as output:
        for name, result, status, seconds, cpu, simulated, log in results:
            output.write(f"{result} {name} exit {status} {seconds:.1f} s cpu {cpu:.1f} s "
                         f"limit {limits[name]:.0f} s simulated {simulated} us {log}\n")
    write_run_times(build, tests, results)

    # known failures that fail are counted, not held against the run
    bad = []
    known_failed = []
    known_passed = []
    for name, result, status, _seconds, _cpu, _simulated, log in results:
        if result in ("timeout", "crash"):
            bad.append(f"{name} ({result}, exit {status}, log {log})")
        elif result == "fail" and name in known:
            known_failed.append(name)
        elif result == "fail":
            bad.append(f"{name} (exit {status}, log {log})")
        elif name in known:
            known_passed.append(name)
    passed = sum(1 for result in results if result[1] == "pass")
    print(f"verilator: {passed} passed, {len(known_failed)} known failures failed, "
          f"{len(bad)} failed, of {len(results)} tests")
    if known_failed:
        print(f"known failures that failed: {' '.join(known_failed)}")
    if known_passed:
        print(f"known failures that passed: {' '.join(known_passed)}")
    for text in bad:
        print(f"FAIL {text}")

    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = usage.ru_utime + usage.ru_stime
    if only:
        print(f"time: build {built - started:.0f} s, wall {time.time() - started:.0f} s")
        return 0 if not bad and passed + len(known_failed) > 0 else 1

    # only passing tests count toward coverage
    data = [str(build / "runs" / name / "coverage.dat")
            for name, result, *_ in results if result == "pass"]
    if not data:
        fail("no test passed, so there is no coverage data")
    merged = build / "merged.dat"
    info = build / "merged.info"
    if subprocess.run(["verilator_coverage", "-write", str(merged), *data]).returncode != 0:
        fail("verilator_coverage could not merge the data")
    if subprocess.run(["verilator_coverage", "-write-info", str(info), str(merged)]).returncode:
        fail("verilator_coverage could not write the lcov file")
    with open(build / "report.txt", "w") as output:
        report = subprocess.run(["python3", str(HERE / "report.py"), str(merged), str(info),
                                 str(EXCLUSIONS), str(COVER_SOURCE)],
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        output.write(report.stdout)
    print(report.stdout, end="")

    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = usage.ru_utime + usage.ru_stime
    print(f"time: build {built - started:.0f} s, wall {time.time() - started:.0f} s, "
          f"cpu {cpu:.0f} s, {jobs} jobs")
    if bad:
        fail(f"{len(bad)} tests failed, timed out or crashed under Verilator")
    if report.returncode != 0:
        fail("coverage below target, a cover point missed or a report line not understood")
    print("coverage: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
