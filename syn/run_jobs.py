#!/usr/bin/env python3
"""Run make targets in parallel within a memory budget and a core count."""

import argparse
import os
import pathlib
import signal
import subprocess
import sys
import time

POLL_SECONDS = 5


def memory_total_gb():
    with open("/proc/meminfo") as meminfo:
        for line in meminfo:
            if line.startswith("MemTotal:"):
                return int(line.split()[1]) / 2**20
    raise RuntimeError("no MemTotal in /proc/meminfo")


def memory_available_gb():
    with open("/proc/meminfo") as meminfo:
        for line in meminfo:
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) / 2**20
    raise RuntimeError("no MemAvailable in /proc/meminfo")


def parse_job(text):
    # target:GB:threads
    try:
        target, memory, threads = text.rsplit(":", 2)
        return {"target": target, "memory": float(memory), "threads": int(threads)}
    except ValueError:
        raise argparse.ArgumentTypeError(f"job {text!r} is not target:GB:threads")


def child_environment():
    # The children are make runs of their own, outside our job server
    environment = dict(os.environ)
    flags = [flag for flag in environment.get("MAKEFLAGS", "").split()
             if not flag.startswith(("--jobserver", "-j"))]
    environment["MAKEFLAGS"] = " ".join(flags)
    environment.pop("MFLAGS", None)
    return environment


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--memory", type=float, default=0,
                        help="budget in GB, 0 for the machine's memory less --reserve")
    parser.add_argument("--reserve", type=float, default=2)
    parser.add_argument("--cores", type=int, default=0, help="0 for every core")
    parser.add_argument("--log-dir", required=True, type=pathlib.Path)
    parser.add_argument("--make", default="make")
    parser.add_argument("jobs", nargs="+", type=parse_job)
    args = parser.parse_args()

    budget = args.memory or memory_total_gb() - args.reserve
    cores = args.cores or os.cpu_count()
    args.log_dir.mkdir(parents=True, exist_ok=True)

    # Biggest first. A job larger than the budget or the cores runs alone.
    waiting = sorted(args.jobs, key=lambda job: -job["memory"])
    for job in waiting:
        job["slot_memory"] = min(job["memory"], budget)
        job["slot_threads"] = min(job["threads"], cores)
        if job["memory"] > budget:
            print(f"jobs: {job['target']} needs about {job['memory']:g} GB, more than the "
                  f"budget of {budget:.1f} GB, so it runs alone", flush=True)
    print(f"jobs: {len(waiting)} jobs in {budget:.1f} GB and {cores} cores, "
          f"logs in {args.log_dir}", flush=True)

    running = {}
    failed = []
    noted = False

    def stop(signum, frame):
        for process in running:
            os.killpg(process.pid, signal.SIGTERM)
        sys.exit(128 + signum)

    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)

    while waiting or running:
        for process, job in list(running.items()):
            code = process.poll()
            if code is None:
                continue
            del running[process]
            job["log"].close()
            minutes = (time.time() - job["start"]) / 60
            if code == 0:
                print(f"jobs: {job['target']} passed in {minutes:.0f} min", flush=True)
                continue
            failed.append(job["target"])
            print(f"FAIL jobs: {job['target']} stopped with exit {code} after {minutes:.0f} min, "
                  f"log in {job['log_path']}", flush=True)
            lines = job["log_path"].read_text(errors="replace").splitlines()
            for line in lines[-5:]:
                print(f"  {line}", flush=True)

        used_memory = sum(job["slot_memory"] for job in running.values())
        used_threads = sum(job["slot_threads"] for job in running.values())
        for job in list(waiting):
            if used_memory + job["slot_memory"] > budget or used_threads + job["slot_threads"] > cores:
                continue
            # Memory taken by other work on the machine counts as well
            if memory_available_gb() < job["slot_memory"]:
                continue
            waiting.remove(job)
            job["log_path"] = args.log_dir / f"{job['target']}.log"
            job["log"] = open(job["log_path"], "w")
            job["start"] = time.time()
            process = subprocess.Popen([args.make, "--no-print-directory", job["target"]],
                                       stdout=job["log"], stderr=subprocess.STDOUT,
                                       env=child_environment(), start_new_session=True)
            running[process] = job
            used_memory += job["slot_memory"]
            used_threads += job["slot_threads"]
            print(f"jobs: {job['target']} started at {time.strftime('%H:%M')} "
                  f"({job['memory']:g} GB, {job['threads']} thread{'s' if job['threads'] > 1 else ''})", flush=True)
        if waiting and not running and not noted:
            print(f"jobs: waiting for {waiting[0]['slot_memory']:g} GB to be free on the machine",
                  flush=True)
            noted = True
        if waiting or running:
            time.sleep(POLL_SECONDS)

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
