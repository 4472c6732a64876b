#!/usr/bin/env python3
# ============================================================================
# run_tests.py : build and run make test targets in parallel
# ============================================================================
"""usage: run_tests.py "<tests>" "<known-issue tests>" <jobs> <build folder>"""

import os
import re
import subprocess
import sys
import time

FAILURE = re.compile(r"(^|[^A-Za-z])FAIL([^A-Za-z]|$)|%Error|%Fatal", re.M)


# ----------------------------------------------------------------------------
# Make database
# ----------------------------------------------------------------------------
def database():
    text = subprocess.run(["make", "-pnq"], capture_output=True, text=True).stdout
    needs, recipes = {}, set()
    target = None
    for line in text.splitlines():
        match = re.match(r"^([^#\s][^:=]*):(?!=)\s*(.*)$", line)
        if match and " " not in match.group(1):
            target = match.group(1)
            needs[target] = match.group(2).split("|")[0].split()
        elif line.startswith("#  recipe to execute") and target:
            recipes.add(target)
        elif not line:
            target = None
    return needs, recipes


def generated(item, needs, recipes, seen=None):
    """Targets with a recipe that item depends on, itself excluded."""
    seen = set() if seen is None else seen
    for need in needs.get(item, []):
        if need in recipes and need not in seen:
            seen.add(need)
            generated(need, needs, recipes, seen)
    return seen


# ----------------------------------------------------------------------------
# Jobs
# ----------------------------------------------------------------------------
# Each simulator or input file is built once, by one make. Files that share
# a generated prerequisite go to the same make, so that nothing is built
# twice at the same time. Builds for the top-level tests start first, ready
# tests go before the other builds, and a test starts as soon as its files
# are built.
def plan(tests, needs, recipes):
    items = {test: [n for n in needs.get(f"test-{test}", []) if "/" in n] for test in tests}
    groups = []
    for item in sorted({n for names in items.values() for n in names}):
        below = generated(item, needs, recipes) | {item}
        joined = [g for g in groups if g["below"] & below]
        for group in joined:
            groups.remove(group)
        groups.append({
            "items": sorted({item}.union(*[g["items"] for g in joined])),
            "below": below.union(*[g["below"] for g in joined]),
        })
    group_of = {item: index for index, group in enumerate(groups) for item in group["items"]}
    top = {group_of[n] for test, names in items.items() if test.startswith("top-") for n in names}
    users = [sum(any(group_of[n] == index for n in names) for names in items.values())
             for index in range(len(groups))]
    builds = []
    for index, group in enumerate(groups):
        simulator = any(re.search(r"/(sim|V\w+)$", item) for item in group["items"])
        builds.append({"kind": "build", "name": f"build-{index}", "items": group["items"],
                       "rank": (0 if index in top else 2, not simulator, -users[index]),
                       "after": set()})
    runs = [{"kind": "test", "name": test, "rank": (1,),
             "after": {f"build-{group_of[n]}" for n in names}} for test, names in items.items()]
    return builds + runs


def start(job, logdir):
    log = open(os.path.join(logdir, f"{job['name']}.log"), "w")
    if job["kind"] == "build":
        command = ["make", "--no-print-directory", "-k"] + job["items"]
    else:
        command = ["make", "--no-print-directory", f"test-{job['name']}"]
    job["start"] = time.time()
    return subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT)


def run(jobs, slots, logdir):
    waiting = list(jobs)
    running = {}
    status = {}
    while waiting or running:
        for job in list(waiting):
            if any(status.get(name) == "failed" for name in job["after"]):
                waiting.remove(job)
                status[job["name"]] = "failed"
                job["verdict"] = "FAIL"
                job["note"] = "not-built"
        ready = [job for job in waiting if all(status.get(name) == "ok" for name in job["after"])]
        ready.sort(key=lambda job: job["rank"])
        while ready and len(running) < slots:
            job = ready.pop(0)
            waiting.remove(job)
            running[job["name"]] = (job, start(job, logdir))
        time.sleep(0.2)
        for name, (job, process) in list(running.items()):
            if process.poll() is None:
                continue
            del running[name]
            seconds = round(time.time() - job["start"])
            ok = process.returncode == 0
            if job["kind"] == "test":
                with open(os.path.join(logdir, f"{name}.log"), errors="replace") as log:
                    # a FAIL line or a simulator error counts even when the exit status is 0
                    ok = ok and not FAILURE.search(log.read())
                job["verdict"] = "PASS" if ok else "FAIL"
                job["note"] = f"{seconds}s"
            status[name] = "ok" if ok else "failed"
    return status


# ----------------------------------------------------------------------------
# Tally
# ----------------------------------------------------------------------------
def main():
    tests = sys.argv[1].split()
    known = set(sys.argv[2].split())
    slots = int(sys.argv[3])
    logdir = os.path.join(sys.argv[4], "logs")
    if not tests:
        print("no tests defined")
        return 1
    subprocess.run(["rm", "-rf", logdir])
    os.makedirs(logdir)

    needs, recipes = database()
    jobs = plan(tests, needs, recipes)
    builds = [job for job in jobs if job["kind"] == "build"]
    print(f"building {sum(len(job['items']) for job in builds)} simulators and inputs in "
          f"{len(builds)} makes, {len(tests)} tests, {slots} jobs (logs in {logdir})", flush=True)
    status = run(jobs, slots, logdir)

    passed = failed = known_failed = 0
    results = sorted((job for job in jobs if job["kind"] == "test"), key=lambda job: job["name"])
    for job in results:
        print(f"{job['verdict']} {job['name']} {job['note']}")
    for job in results:
        name = job["name"]
        if job["verdict"] == "PASS":
            passed += 1
            if name in known:
                print(f"note: known-issue test {name} now passes")
        elif name in known:
            known_failed += 1
            print(f"known issue: {name} (doc/known_issues.rst)")
        else:
            failed += 1
            if job["note"] == "not-built":
                print(f"---- {name}: a simulator or input did not build (build-*.log in {logdir})")
            else:
                print(f"---- {name} (last lines of {logdir}/{name}.log)")
                with open(os.path.join(logdir, f"{name}.log"), errors="replace") as log:
                    print("".join(log.readlines()[-20:]), end="")
    for job in builds:
        if status.get(job["name"]) == "failed":
            print(f"---- {job['name']} ({' '.join(job['items'])}), last lines of its log")
            with open(os.path.join(logdir, f"{job['name']}.log"), errors="replace") as log:
                print("".join(log.readlines()[-20:]), end="")
    print(f"known-issue tests failing as listed: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
