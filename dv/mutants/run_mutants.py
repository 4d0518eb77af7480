#!/usr/bin/env python3
# Mutation run: applies each one-line fault of mutants.csv to a copy of rtl/ and dv/,
# builds the row's bench with Verilator (ccache for unchanged objects) and runs its one test.
import csv
import os
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.csv"
BUILD = Path(os.environ.get("BUILD", "build"))
if not BUILD.is_absolute():
    BUILD = ROOT / BUILD
OUT = BUILD / "mutants"
NPROC = int(os.environ.get("NPROC") or os.cpu_count())
JOBS = int(os.environ.get("JOBS") or NPROC)
RUN_LIMIT_S = int(os.environ.get("MUTANT_RUN_LIMIT_S", "1800"))  # wall clock; hitting it is no kill

# Same benches and flags as the Makefile's test target: bench -> (dir, top, list, defines).
BENCHES = {
    "tb_pkt": ("pkt", "tb_pkt", "tests.txt", []),
    "tb_pbuf": ("pbuf", "tb_pbuf", "tests.txt", []),
    "tb_dma_composite": ("dma", "tb_dma", "tests.txt", []),
    "tb_dma_single": ("dma", "tb_dma", "tests_single.txt", ["+define+MKV_CFG_SINGLE"]),
    "tb_top_composite": ("tb", "tb_top", "tests_composite.txt", []),
    "tb_top_single": ("tb", "tb_top", "tests_single.txt", ["+define+MKV_CFG_SINGLE"]),
}
# Verilator flags of the Makefile's test builds (given by `make mutants`), so that every
# object a mutant leaves unchanged is a ccache hit from the test run's own build.
VFLAGS = os.environ.get("VFLAGS", "").split()


def test_args(bench, test):
    """Plusargs of one line of the bench's test list, with the run script's random-reset seed."""
    bdir, _, lst, _ = BENCHES[bench]
    for line in (ROOT / "dv" / bdir / lst).read_text().splitlines():
        if line.startswith("xfail:"):
            line = line.split("|", 1)[1]
        fields = line.split()
        if fields and fields[0] == test:
            seed = next((a.split("=", 1)[1] for a in fields[1:] if a.startswith("+seed=")), "1")
            return fields[1:] + ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    return None


def build(work, bench, log):
    """Build the bench in work/obj: returns (ok, seconds)."""
    bdir, top, _, defines = BENCHES[bench]
    env = dict(os.environ, OBJCACHE="ccache", CCACHE_DIR=str(BUILD / "ccache"),
               CCACHE_BASEDIR=str(ROOT), CCACHE_NOHASHDIR="1", TMPDIR="/tmp")
    threads = max(1, NPROC // JOBS)
    verilate = ["verilator", *VFLAGS, *defines, "-f", f"dv/{bdir}/{top}.f", "--top-module", top,
                "-o", "sim", "-Mdir", "obj"]
    compile_cpp = ["make", "-s", f"-j{threads}", "-C", "obj", "-f", f"V{top}.mk", "OBJCACHE=ccache"]
    t0 = time.monotonic()
    with open(log, "w") as f:
        ok = all(subprocess.run(cmd, cwd=work, env=env, stdout=f, stderr=subprocess.STDOUT).returncode == 0
                 for cmd in (verilate, compile_cpp))
    return ok, time.monotonic() - t0


def passed_in_test_run(bench, test):
    """The unmutated test passed in the last `make test` with the bench's current binary."""
    result = BUILD / "logs" / bench / f"{test}.result"
    binary = BUILD / bench / "sim"
    if not (result.is_file() and binary.is_file()) or result.stat().st_mtime < binary.stat().st_mtime:
        return False
    first = result.read_text().splitlines()[:1]
    return bool(first) and first[0].split() == [test, "PASS"]


def run(work, bench, test, log):
    """Run one test line of the bench: returns (verdict, seconds)."""
    args = test_args(bench, test)
    t0 = time.monotonic()
    with open(log, "a") as f:
        f.write("\n=== run " + " ".join(args) + "\n")
        f.flush()
        try:
            ran = subprocess.run(["obj/sim", *args], cwd=work, stdout=f, stderr=subprocess.STDOUT,
                                 timeout=RUN_LIMIT_S)
            rc = ran.returncode
        except subprocess.TimeoutExpired:
            rc = None
    seconds = time.monotonic() - t0
    text = Path(log).read_text(errors="replace").rsplit("\n=== run ", 1)[1]
    verdicts = [l for l in text.splitlines() if l.startswith(("TEST PASSED", "TEST FAILED"))]
    if rc is None:
        return "ERROR (wall-clock limit)", seconds
    if (verdicts and verdicts[-1].startswith("TEST FAILED")) or rc != 0:
        return "KILLED", seconds
    if verdicts:
        return "SURVIVED", seconds
    return "ERROR (no verdict)", seconds


def prepare(work, edit=None):
    """Fresh copy of rtl/ and dv/; edit = (file, old, new) replaces the one line equal to old."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for d in ("rtl", "dv", "sw"):
        shutil.copytree(ROOT / d, work / d, ignore=shutil.ignore_patterns("mutants"))
    if edit is None:
        return None
    path, old, new = edit
    lines = (work / path).read_text().split("\n")
    hits = [i for i, l in enumerate(lines) if l.strip() == old]
    if len(hits) != 1:
        return f"cannot apply ({len(hits)} lines match the old text)"
    indent = lines[hits[0]][: len(lines[hits[0]]) - len(lines[hits[0]].lstrip())]
    lines[hits[0]] = indent + new
    (work / path).write_text("\n".join(lines))
    return None


def run_eqy(row, log):
    eqy = ROOT / "dv/mutants" / f"{row['id']}.eqy"
    work = OUT / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    t0 = time.monotonic()
    with open(log, "w") as f:
        ran = subprocess.run(["eqy", "-f", str(eqy), "-d", str(work / "eqy")], cwd=ROOT,
                             stdout=f, stderr=subprocess.STDOUT)
    ok = ran.returncode == 0 and "Successfully proved designs equivalent" in Path(log).read_text()
    return ("EQUIVALENT" if ok else "ERROR (eqy did not prove equivalence)"), time.monotonic() - t0, 0.0


def main():
    if not VFLAGS:
        sys.exit("mutants: VFLAGS not set (run it through make mutants)")
    for tool in ("verilator", "ccache"):
        if shutil.which(tool) is None:
            sys.exit(f"mutants: {tool} not found on PATH")
    with open(TABLE, newline="") as f:
        rows = list(csv.DictReader(f))
    for r in rows:  # old and new are RST inline literals, so the table page shows them as written
        for key in ("old", "new"):
            if not (r[key].startswith("``") and r[key].endswith("``")):
                sys.exit(f"mutants: {r['id']}: {key} text is not written as ``...``")
            r[key] = r[key][2:-2]
    if any(r["notes"].startswith("equivalent, eqy") for r in rows) and shutil.which("eqy") is None:
        sys.exit("mutants: eqy not found on PATH")
    if sum(r["notes"].startswith("waived:") for r in rows) > 2:
        sys.exit("mutants: more than two waived rows")
    only = os.environ.get("ONLY")  # comma-separated ids, to rerun a few while debugging
    if only:
        rows = [r for r in rows if r["id"] in only.split(",")]
    for r in rows:
        if r["bench"] not in BENCHES or test_args(r["bench"], r["test"]) is None:
            sys.exit(f"mutants: {r['id']}: no test {r['test']} in bench {r['bench']}")
    OUT.mkdir(parents=True, exist_ok=True)
    t_start = time.monotonic()

    # The unmutated design must pass every test used: otherwise a kill proves nothing.
    # These builds also fill the ccache for the mutants of each bench.
    # A test that passed in the last `make test` (same sources, same flags) is not run again:
    # that run's builds also filled the ccache.
    base_jobs = sorted({(r["bench"], r["test"]) for r in rows if not r["notes"].startswith("equivalent")})
    for b, t in base_jobs:
        if passed_in_test_run(b, t):
            print(f"base {b:18s} {t:28s} ok in make test", flush=True)
    base_jobs = [(b, t) for b, t in base_jobs if not passed_in_test_run(b, t)]
    benches = sorted({b for b, _ in base_jobs})

    def base_build(bench):
        work = OUT / f"base_{bench}"
        prepare(work)
        return build(work, bench, work / "build.log")

    def base_run(job):
        bench, test = job
        if not built[bench][0]:
            return "ERROR (build failed)", 0.0
        return run(OUT / f"base_{bench}", bench, test, OUT / f"base_{bench}" / f"{test}.log")

    with ThreadPoolExecutor(max_workers=JOBS) as pool:
        built = dict(zip(benches, pool.map(base_build, benches)))
        base_failed = False
        for (b, t), (verdict, t_run) in zip(base_jobs, pool.map(base_run, base_jobs)):
            state = "ok" if verdict == "SURVIVED" else f"FAILED: {verdict}"
            print(f"base {b:18s} {t:28s} {state}  build {built[b][1]:5.0f} s  run {t_run:5.0f} s",
                  flush=True)
            base_failed |= verdict != "SURVIVED"
    if base_failed:
        sys.exit("mutants: a test fails on the unmutated design; no mutant was run")

    def one(r):
        log = OUT / f"{r['id']}.log"
        if r["notes"].startswith("equivalent, eqy"):
            return run_eqy(r, log)
        work = OUT / r["id"]
        err = prepare(work, (r["file"], r["old"], r["new"]))
        if err:
            return f"ERROR ({err})", 0.0, 0.0
        ok, t_build = build(work, r["bench"], log)
        if not ok:
            return "ERROR (build failed)", t_build, 0.0
        verdict, t_run = run(work, r["bench"], r["test"], log)
        return verdict, t_build, t_run

    passed = failed = blocking = 0
    with ThreadPoolExecutor(max_workers=JOBS) as pool:
        for r, (verdict, tb, tr) in zip(rows, pool.map(one, rows)):
            waived = r["notes"].startswith("waived:") and verdict == "SURVIVED"
            ok = verdict in ("KILLED", "EQUIVALENT")
            passed += ok
            failed += not ok
            blocking += not ok and not waived
            print(f"{r['id']:4s} {r['class']:7s} {r['bench']:16s} {r['test']:28s} "
                  f"{verdict}{' (waived)' if waived else ''}  build {tb:5.0f} s  run {tr:5.0f} s",
                  flush=True)
            # Keep the copy only where it is needed to look at a survivor or an error.
            if ok and (OUT / r["id"]).exists():
                shutil.rmtree(OUT / r["id"])
    print(f"mutants: total {time.monotonic() - t_start:.0f} s")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if blocking else 0)


if __name__ == "__main__":
    main()
