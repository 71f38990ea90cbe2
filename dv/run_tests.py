#!/usr/bin/env python3
import argparse
import concurrent.futures
import glob
import json
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

KNOWN_ISSUE = re.compile(r"^- ``([^`]+)``:\s*(\S.*)$")
EXPECTED_FAILURE = re.compile(r"^``([^`]+)``\s+(\d+)\s+``(.+)``$")
SUMMARY = re.compile(r"^(\d+) checks, (\d+) (?:failed|errors)\b")
REPORT = re.compile(r"^(?:\[[^\]]*\]\s*)?%?(?:error|fatal)\b", re.IGNORECASE)


def read_tests(root):
    tests = []
    lists = sorted(glob.glob(os.path.join(root, "dv/tb/*/tests.list")))
    for path in lists:
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                words = line.split("#", 1)[0].split()
                if not words:
                    continue
                if len(words) < 5:
                    sys.exit(f"{path}:{number}: expected name top filelist seed generator")
                name, top, filelist, seed, generator = words[:5]
                tests.append(dict(name=name, top=top, filelist=filelist, seed=seed,
                                  generator=generator, plusargs=words[5:], source=path))
    names = [test["name"] for test in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        sys.exit("test names listed twice: " + " ".join(duplicates))
    return tests, lists


def read_known_issues(root):
    path = os.path.join(root, "doc/known_issues.rst")
    known = {}
    expected = {}
    if os.path.exists(path):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                match = KNOWN_ISSUE.match(line.strip())
                if match:
                    known[match.group(1)] = match.group(2)
                match = EXPECTED_FAILURE.match(line.strip())
                if match:
                    try:
                        pattern = re.compile(match.group(3))
                    except re.error as error:
                        sys.exit(f"{path}:{number}: bad pattern: {error}")
                    expected.setdefault(match.group(1), []).append((int(match.group(2)), pattern))
    return known, expected


def unlisted_failure(result, expected):
    if not expected:
        return "no expected failure is listed"
    if result["status"] != "FAIL":
        return f"{result['status']}, not FAIL"
    with open(result["log"], errors="replace") as handle:
        lines = [line.strip() for line in handle]
    summaries = [index for index, line in enumerate(lines) if SUMMARY.match(line)]
    if len(summaries) != 1:
        return f"{len(summaries)} summary lines, not 1"

    # the testbench ends with $fatal just after its summary, so only the lines above it are read
    failed = int(SUMMARY.match(lines[summaries[0]]).group(2))
    if failed != sum(count for count, _ in expected):
        return f"{failed} failing checks, {sum(count for count, _ in expected)} listed"
    seen = [0] * len(expected)
    for line in lines[:summaries[0]]:
        if not REPORT.match(line):
            continue
        for index, (_, pattern) in enumerate(expected):
            if pattern.fullmatch(line):
                seen[index] += 1
                break
        else:
            return f"unlisted report: {line}"
    for (count, pattern), number in zip(expected, seen):
        if number != count:
            return f"{number} reports match ``{pattern.pattern}``, {count} listed"
    return None


def command_template(sim, step):
    variable = f"MW_{sim.upper()}_{step}"
    value = os.environ.get(variable)
    if value is None:
        sys.exit(f"{variable} is not set: run the tests through make")
    return value


def run_step(command, log_path, cwd, deadline, env=None):
    remaining = deadline - time.monotonic()
    if remaining <= 0:
        return "timeout"
    with open(log_path, "w") as log:
        log.write("$ " + command + "\n")
        log.flush()
        process = subprocess.Popen(["bash", "-c", command], cwd=cwd, env=env, stdout=log,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=remaining)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout"
    return code


class SharedBuilds:

    def __init__(self, build_dir, timeout):
        self.build_dir = build_dir
        self.timeout = timeout
        self.lock = threading.Lock()
        self.entries = {}

    def get(self, test, template, root):
        key = (test["top"], test["filelist"])
        with self.lock:
            entry = self.entries.setdefault(key, dict(lock=threading.Lock(), code=None))
        with entry["lock"]:
            if entry["code"] is None:
                stem = os.path.splitext(test["filelist"])[0].replace("/", "_")
                obj = os.path.join(self.build_dir, "_obj", f"{test['top']}-{stem}")
                os.makedirs(obj, exist_ok=True)
                entry["obj"] = obj
                entry["log"] = os.path.join(obj, "build.log")
                fields = dict(top=test["top"], filelist=test["filelist"], obj=obj, root=root)
                start = time.monotonic()
                entry["code"] = run_step(template.format(**fields), entry["log"], root,
                                         start + self.timeout)
                entry["seconds"] = time.monotonic() - start
        return entry


def run_test(test, args, root, shared):
    out = os.path.join(os.path.abspath(args.build_dir), test["name"])
    os.makedirs(out, exist_ok=True)
    start = time.monotonic()
    deadline = start + args.timeout
    fields = dict(top=test["top"], filelist=test["filelist"], seed=test["seed"], out=out,
                  root=root, plusargs=" ".join(shlex.quote(p) for p in test["plusargs"]))
    result = dict(name=test["name"], out=out)

    # stimulus
    if test["generator"] != "-":
        env = dict(os.environ)
        env["PYTHONPATH"] = os.path.join(root, "dv/model") + os.pathsep + env.get("PYTHONPATH", "")
        command = " ".join(shlex.quote(word) for word in [
            sys.executable, test["generator"], "--out", out, "--seed", test["seed"]])
        code = run_step(command, os.path.join(out, "generate.log"), root, deadline, env)
        if code != 0:
            result["status"] = "TIMEOUT" if code == "timeout" else "BUILD"
            result["log"] = os.path.join(out, "generate.log")
            return result

    # build, shared between the tests of one top and file list when the templates allow it
    if "{obj}" in args.build:
        generated = time.monotonic() - start
        entry = shared.get(test, args.build, root)
        code = entry["code"]
        fields["obj"] = entry["obj"]
        build_log = entry["log"]
        result["build_seconds"] = round(entry["seconds"], 1)
        # the shared build is not charged to the test's own limit
        start = time.monotonic() - generated
        deadline = start + args.timeout
    else:
        build_log = os.path.join(out, "build.log")
        code = run_step(args.build.format(**fields), build_log, root, deadline)
    if code != 0:
        result["status"] = "TIMEOUT" if code == "timeout" else "BUILD"
        result["log"] = build_log
        return result
    run_log = os.path.join(out, "run.log")
    code = run_step(args.run.format(**fields), run_log, root, deadline)
    result["log"] = run_log
    result["seconds"] = round(time.monotonic() - start, 1)
    if code == "timeout":
        result["status"] = "TIMEOUT"
        return result
    with open(run_log, errors="replace") as handle:
        passed_line = any(line.strip() == "TEST PASSED" for line in handle)
    if code == 0 and passed_line:
        result["status"] = "PASS"
    elif code < 0 or code >= 128:
        result["status"] = "CRASH"
    else:
        result["status"] = "FAIL"
    result["exit"] = code
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", default="sim")
    parser.add_argument("--root", default=".")
    parser.add_argument("--build-dir")
    parser.add_argument("--only", action="append", default=[])
    parser.add_argument("--skip", action="append", default=[])
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=600)
    parser.add_argument("--build-timeout", type=float, default=1800)
    parser.add_argument("--results")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    args.build_dir = args.build_dir or os.path.join(root, "build", "test")
    args.build = command_template(args.sim, "BUILD")
    args.run = command_template(args.sim, "RUN")
    tests, lists = read_tests(root)
    if not lists:
        sys.exit("no dv/tb/*/tests.list found")
    if args.only:
        missing = set(args.only) - {test["name"] for test in tests}
        if missing:
            sys.exit("no such test: " + " ".join(sorted(missing)))
        tests = [test for test in tests if test["name"] in args.only]
    if args.skip:
        missing = set(args.skip) - {test["name"] for test in tests}
        if missing:
            sys.exit("no such test to skip: " + " ".join(sorted(missing)))
        tests = [test for test in tests if test["name"] not in args.skip]
    if not tests:
        sys.exit("the test lists name no test")
    known, expected = read_known_issues(root)

    # with shared builds, start every build early: first tests of each top and file list first
    if "{obj}" in args.build:
        seen = {}
        for test in tests:
            key = (test["top"], test["filelist"])
            test["round"] = seen.get(key, 0)
            seen[key] = test["round"] + 1
        tests.sort(key=lambda test: test["round"])

    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        shared = SharedBuilds(os.path.abspath(args.build_dir), args.build_timeout)
        futures = [pool.submit(run_test, test, args, root, shared) for test in tests]
        results = []
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            results.append(result)
            seconds = f"  {result['seconds']:.0f} s" if "seconds" in result else ""
            print(f"{result['status']:8} {result['name']}{seconds}  "
                  f"({os.path.relpath(result['log'], root)})", flush=True)

    results.sort(key=lambda result: result["name"])
    passed = [r for r in results if r["status"] == "PASS"]
    failed = [r for r in results if r["status"] != "PASS"]
    unexpected = []
    for result in failed:
        if result["name"] in known:
            difference = unlisted_failure(result, expected.get(result["name"], []))
            if difference is None:
                print(f"known issue: {result['name']} failed as listed ({known[result['name']]})")
                continue
            result["unlisted"] = difference
        unexpected.append(result)
    for result in passed:
        if result["name"] in known:
            print(f"known issue: {result['name']} now passes; take it off the known-issues list")
    for result in unexpected:
        reason = f", not as listed: {result['unlisted']}" if "unlisted" in result else ""
        print(f"failed: {result['name']} ({result['status']}{reason}), see {result['log']}")
    if args.results:
        with open(args.results, "w") as handle:
            json.dump(results, handle, indent=1)
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
