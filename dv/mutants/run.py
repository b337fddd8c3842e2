#!/usr/bin/env python3
"""Runs the deliberate test bugs of mutants.tsv, each on its own copy of the tree."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import draw  # noqa: E402

WAIVER_LIMIT = 2
# A waived survivor must be proved equivalent to the original at these sizes
EQY_PORTS = (4, 32)
EQY_DEPTH = 2
# Builds of a top-level test can take several minutes on top of the test's
# own time-out, which the Makefile applies to the run alone
WALL_CLOCK_SECONDS = 2400
COPY_IGNORE = shutil.ignore_patterns(".git", "build", "build-*", "__pycache__")


def read_names(path, with_reason):
    """Names from a list file. With with_reason, every entry needs '# reason'."""
    names = {}
    if not path.exists():
        return names, []
    problems = []
    for line in path.read_text().splitlines():
        name = line.split("#", 1)[0].strip()
        if not name:
            continue
        reason = line.split("#", 1)[1].strip() if "#" in line else ""
        if with_reason and not reason:
            problems.append(f"{path.name}: {name} has no reason")
        names[name] = reason
    return names, problems


def normalized(text):
    return " ".join(text.split())


def locate(lines, row):
    """Index of the row's line: its own number if the text still matches, else
    the nearest line with the same text, else None (the line is gone)."""
    wanted = normalized(row["old text"])
    matches = [
        index
        for index, line in enumerate(lines)
        if normalized(draw.strip_comment(line)) == wanted
    ]
    if not matches:
        return None
    recorded = int(row["line"]) - 1
    return min(matches, key=lambda index: abs(index - recorded))


def copy_tree(root, target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(root, target, ignore=COPY_IGNORE, symlinks=True)


def run_test(tree, test):
    """Builds and runs one test in a copy. Returns (outcome, detail)."""
    # The copy's make must not join the job server of the make that called us
    environment = {
        key: value
        for key, value in os.environ.items()
        if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")
    }
    try:
        with (tree / "mutant.log").open("w") as log:
            subprocess.run(
                ["make", "--no-print-directory", "-C", str(tree), f"test-{test}"],
                stdout=log,
                stderr=subprocess.STDOUT,
                env=environment,
                timeout=WALL_CLOCK_SECONDS,
                check=False,
            )
    except subprocess.TimeoutExpired:
        return "timeout", f"no result within {WALL_CLOCK_SECONDS} s"
    build = tree / "build"
    # Build folders may be nested (ingress/buffer_p4)
    if any(build.rglob("build.failed")):
        return "nobuild", "the copy does not build"
    result = build / test / "result"
    if not result.exists():
        return "error", f"no result file for {test}"
    outcome = result.read_text().split("|", 1)[0].strip()
    if outcome == "PASS":
        return "pass", outcome
    if outcome.startswith("TIMEOUT"):
        return "timeout", outcome
    return "fail", outcome


def run_mutant(root, work, row):
    """Applies one fault to a fresh copy and runs its catching test there."""
    tree = work / row["id"]
    copy_tree(root, tree)
    line = apply_mutant(tree, row)
    if line is None:
        return "gone", "line is gone", None

    outcome, detail = run_test(tree, row["catching test"])
    status = {"pass": "survived", "fail": "killed"}.get(outcome, outcome)
    return status, detail, line


def apply_mutant(tree, row):
    """Writes the row's fault into the copy. Returns the line number or None."""
    path = tree / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return None
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = (indent + row["new text"]).rstrip() + "\n"
    path.write_text("".join(lines))
    return index + 1


EQY_SCRIPT = """[gold]
{read} {gold_files} --top {top}
prep -top {top}

[gate]
{read} {gate_files} --top {top}
prep -top {top}

[strategy sat]
use sat
depth {depth}
"""


def prove_equivalent(root, work, row, ports):
    """Compares the row's module with its mutated copy in eqy at one port
    count. Returns (proved, detail)."""
    tree = work / f"{row['id']}_eqy_p{ports}"
    copy_tree(root, tree)
    if apply_mutant(tree, row) is None:
        return False, "line is gone"
    top = Path(row["file"]).stem
    files = [line.split("//", 1)[0].strip() for line in (root / "rtl" / "mcq.f").read_text().splitlines()]
    files = [name for name in files if name]
    # Every other module is the same source in both trees, so it is kept as a
    # black box and only its parameters and connections are compared
    others = [
        Path(name).stem
        for name in files
        if not name.startswith("rtl/if/") and not name.endswith("_pkg.sv") and Path(name).stem != top
    ]
    read = f"read_slang -D MCQ_NUM_PORTS={ports} " + " ".join(
        f"--blackboxed-module {module}" for module in others
    )
    config = EQY_SCRIPT.format(
        read=read,
        gold_files=" ".join(str(root / name) for name in files),
        gate_files=" ".join(str(tree / name) for name in files),
        top=top,
        depth=EQY_DEPTH,
    )
    (tree / "equivalence.eqy").write_text(config)
    environment = dict(os.environ, TMPDIR="/tmp", TERM=os.environ.get("TERM", "xterm"))
    try:
        result = subprocess.run(
            ["eqy", "-j", "2", "-f", "equivalence.eqy"],
            cwd=tree,
            capture_output=True,
            text=True,
            env=environment,
            timeout=WALL_CLOCK_SECONDS,
            check=False,
        )
    except subprocess.TimeoutExpired:
        return False, f"eqy gave no result within {WALL_CLOCK_SECONDS} s"
    (tree / "eqy.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
        return True, f"eqy proved {top} equivalent at {ports} ports"
    return False, f"eqy did not prove {top} equivalent at {ports} ports (log in {tree}/eqy.log)"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=Path, default=draw.HERE.parent.parent)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--ids", help="comma-separated row ids to run, whatever their unit")
    parser.add_argument("--no-record", action="store_true", help="leave mutants.tsv as it is")
    args = parser.parse_args()

    root = args.root.resolve()
    mutant_dir = root / "dv" / "mutants"
    table_path = mutant_dir / draw.TABLE_NAME
    work = root / os.environ.get("BUILD", "build") / "mutants"
    failures = []

    if not table_path.exists():
        sys.exit(f"FAIL mutants: {table_path} is missing, so no mutant can run")
    rows = draw.read_table(table_path)
    if not rows:
        sys.exit(f"FAIL mutants: {table_path} has no rows, so no mutant can run")

    units, _ = read_names(mutant_dir / "units_in_ci.txt", with_reason=False)
    waivers, problems = read_names(mutant_dir / "waivers.txt", with_reason=True)
    failures += problems
    if len(waivers) > WAIVER_LIMIT:
        failures.append(f"waivers.txt waives {len(waivers)} mutants, at most {WAIVER_LIMIT}")

    if args.ids:
        wanted = set(args.ids.split(","))
        selected = [row for row in rows if row["id"] in wanted]
    else:
        selected = [row for row in rows if row["unit"] in units]
    selected = [row for row in selected if row["status"] not in draw.LEFT_STATUSES]
    if not selected:
        print("no unit in units_in_ci.txt has a live row in mutants.tsv, so no mutant was run")
        if failures:
            for failure in failures:
                print(f"FAIL mutants: {failure}")
            sys.exit(1)
        return

    missing = [row["id"] for row in selected if row["catching test"] in ("", "-")]
    if missing:
        sys.exit(f"FAIL mutants: no catching test for {', '.join(missing)}")

    work.mkdir(parents=True, exist_ok=True)

    # Each catching test must pass on the unchanged tree, or a kill means nothing
    tests = sorted({row["catching test"] for row in selected})
    print(f"baseline: {len(tests)} catching tests on an unchanged copy")
    baseline = {}

    def run_baseline(test):
        tree = work / f"baseline_{test}"
        copy_tree(root, tree)
        return test, run_test(tree, test)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, (outcome, detail) in pool.map(run_baseline, tests):
            baseline[test] = outcome
            if outcome != "pass":
                failures.append(f"catching test {test} does not pass unchanged ({detail})")

    runnable = [row for row in selected if baseline[row["catching test"]] == "pass"]
    print(f"running {len(runnable)} mutants with {args.jobs} jobs")
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_mutant, root, work, row): row for row in runnable}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            results[row["id"]] = future.result()

    # A waiver stands only with an equivalence proof of its own
    proofs = {}
    for row in runnable:
        if row["id"] in waivers and results[row["id"]][0] == "survived":
            for ports in EQY_PORTS:
                proved, detail = prove_equivalent(root, work, row, ports)
                print(f"{row['id']}: {detail}")
                if not proved:
                    proofs[row["id"]] = detail

    # Table
    print(f"Deliberate test bugs, each applied to a copy of the tree under {work.relative_to(root)}/")
    print(f"{'id':<6}{'unit':<10}{'status':<10}{'catching test':<26}file:line  old -> new")
    for row in selected:
        if row["id"] not in results:
            status, detail, line = "not run", "baseline failed", None
        else:
            status, detail, line = results[row["id"]]
        waived = row["id"] in waivers and row["id"] not in proofs
        if status == "survived" and waived:
            shown = "waived"
        else:
            shown = status
        place = f"{row['file']}:{line or row['line']}"
        print(f"{row['id']:<6}{row['unit']:<10}{shown:<10}{row['catching test']:<26}{place}")
        print(f"{'':<16}- {row['old text']}")
        print(f"{'':<16}+ {row['new text'] or '(line removed)'}")
        if status == "survived" and not waived:
            failures.append(f"{row['id']} survived {row['catching test']}")
            if row["id"] in proofs:
                failures.append(f"{row['id']} is waived without a proof: {proofs[row['id']]}")
        elif status in ("timeout", "error", "not run"):
            failures.append(f"{row['id']} has no verdict: {detail}")
        elif status in draw.LEFT_STATUSES:
            print(f"{'':<16}  {row['id']} leaves the table ({detail}); draw.py tops it up")
        if row["id"] in results:
            row["status"] = status
            if line and status not in draw.LEFT_STATUSES:
                row["line"] = str(line)

    counts = {}
    for row in selected:
        counts[row["status"]] = counts.get(row["status"], 0) + 1
    print(", ".join(f"{count} {status}" for status, count in sorted(counts.items())))

    if not args.no_record:
        draw.write_table(table_path, rows)

    for failure in failures:
        print(f"FAIL mutants: {failure}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
