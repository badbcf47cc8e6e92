#!/usr/bin/env python3
"""Run the formal proofs, then each planted fault against its proof."""

import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
FORMAL = ROOT / "formal"
BUILD = Path(os.environ.get("QTM_FORMAL_BUILD", ROOT / "build" / "formal"))
JOBS = int(os.environ.get("QTM_FORMAL_JOBS", os.cpu_count() or 2))
LIMIT = int(os.environ.get("QTM_FORMAL_TIMEOUT", "900"))

# Proofs and their tasks, the longest first; every one must pass
PROOFS = [
    ("replicator", ["bmc", "cover"]),
    ("voter", ["bmc", "cover"]),
    ("rx_accept", [None]),
    ("voter_decide", [None]),
    ("fifo_flip", ["depth4", "depth3"]),
    ("evq_flip", [None]),
]

# Deliberate test bugs: proof, task, file, old text, new text. Each is applied to a copy of
# the file and the proof is run as a bounded check, which must fail. A proof by PDR is run
# as a bounded check of FAULT_DEPTH steps; a bounded proof keeps its depth. ABC's engines are
# replaced by smtbmc with Yices, because their failing traces are not converted back here.
FAULTS = [
    ("replicator_value_passed_over", "replicator", "bmc", "rtl/replicator/qtm_repl_writer.sv",
     "rdval_ready_state && (rdval_ready_i || !enable_i || skip)",
     "rdval_ready_state && (1'b1 || !enable_i || skip)"),
    ("accept_no_w_bypass", "rx_accept", None, "rtl/rx_accept/qtm_rx_accept.sv",
     "if (w_valid_q && same_w_q) begin", "if (1'b0) begin"),
    ("voter_single_copy", "voter_decide", None, "rtl/pio_voter/qtm_pio_vote_decide.sv",
     "if (at_least_two(agree_entry) ||", "if ((agree_entry != '0) ||"),
    ("fifo_no_state_check", "fifo_flip", "depth4", "rtl/common/qtm_fifo.sv",
     "assign state_err = rst_ni && (", "assign state_err = 1'b0 && ("),
    ("evq_no_state_parity", "evq_flip", None, "rtl/rdv_irq/qtm_rdv_evq.sv",
     "(state_parity_q != ^{read_ptr_q, write_ptr_q, count_q});", "1'b0;"),
]

FAULT_DEPTH = 20


def sections(text):
    """Split an sby file into its sections."""
    result = {}
    name = None
    for line in text.splitlines():
        match = re.match(r"^\[(\w+)\]", line)
        if match:
            name = match.group(1)
            result[name] = []
        elif name:
            result[name].append(line)
    return result


def describe(sby_text, task):
    """Engine and depth or induction of one task, as the sby file sets them."""
    parts = sections(sby_text)

    def pick(lines):
        chosen = []
        for line in lines:
            line = line.strip()
            match = re.match(r"^(\w+):\s*(.*)$", line)
            if match:
                if match.group(1) != task:
                    continue
                line = match.group(2)
            if line:
                chosen.append(line)
        return chosen

    options = dict(line.split(None, 1) for line in pick(parts.get("options", [])) if " " in line)
    engine = " ".join(pick(parts.get("engines", [])))
    mode = options.get("mode", "?")
    if mode == "cover":
        depth = f"cover, depth {options.get('depth', '20')}"
    elif mode == "bmc":
        depth = f"bounded, depth {options.get('depth', '20')}"
    elif "pdr" in engine:
        depth = "unbounded (PDR)"
    else:
        depth = f"k-induction, depth {options.get('depth', '20')}"
    return engine, depth


def run_sby(sby_file, task, workdir):
    """Run one task; return its status and seconds."""
    if workdir.exists():
        shutil.rmtree(workdir)
    workdir.parent.mkdir(parents=True, exist_ok=True)
    command = ["sby", "-f", "-d", str(workdir), str(sby_file)]
    if task:
        command.append(task)
    start = time.monotonic()
    try:
        result = subprocess.run(command, cwd=sby_file.parent, capture_output=True, text=True,
                                timeout=LIMIT, env=dict(os.environ, TMPDIR="/tmp"))
    except subprocess.TimeoutExpired:
        return "TIMEOUT", time.monotonic() - start, ""
    seconds = time.monotonic() - start
    log = result.stdout + result.stderr
    (workdir.parent / (workdir.name + ".log")).write_text(log)
    match = re.search(r"DONE \((\w+), rc=\d+\)", log)
    status = match.group(1) if match else "ERROR"
    failed = re.findall(r"failed assertion (\S+ at \S+)", log)
    return status, seconds, failed[0] if failed else ""


def proof_job(name, task):
    sby_file = FORMAL / f"{name}.sby"
    label = f"{name}_{task}" if task else name
    engine, depth = describe(sby_file.read_text(), task)
    status, seconds, failed = run_sby(sby_file, task, BUILD / label)
    ok = status == "PASS"
    detail = f"{engine}, {depth}, {seconds:.1f} s"
    if not ok and failed:
        detail += f", {failed}"
    return ok, f"{'PASS' if ok else 'FAIL'} {label}: {status}, {detail}"


def fault_job(fault, name, task, path, old, new):
    """Apply a fault to a copy and run the proof as a bounded check."""
    source = ROOT / path
    text = source.read_text()
    if text.count(old) != 1:
        return False, f"FAIL fault {fault}: text to replace found {text.count(old)} times in {path}"
    copy_dir = BUILD / "faults" / fault
    copy_dir.mkdir(parents=True, exist_ok=True)
    copy = copy_dir / source.name
    copy.write_text(text.replace(old, new))

    # Point the sby file at the copy and make it a bounded check with traces
    sby_text = (FORMAL / f"{name}.sby").read_text()
    head, files = sby_text.split("[files]\n", 1)
    listed = [line.strip() for line in files.splitlines() if line.strip()]
    relative = os.path.relpath(source, FORMAL)
    if listed.count(relative) != 1:
        return False, f"FAIL fault {fault}: {relative} is not listed once in {name}.sby"
    absolute = [str(copy) if line == relative else str((FORMAL / line).resolve())
                for line in listed]
    sby_text = head + "[files]\n" + "\n".join(absolute) + "\n"
    if "abc pdr" in sby_text:
        sby_text = re.sub(r"\[options\]\n(.*?)\n\n",
                          f"[options]\nmode bmc\ndepth {FAULT_DEPTH}\n\n", sby_text, flags=re.S)
    if "abc " in sby_text:
        sby_text = re.sub(r"\[engines\]\n(.*?)\n\n", "[engines]\nsmtbmc yices\n\n", sby_text,
                          flags=re.S)
    sby_file = copy_dir / f"{name}.sby"
    sby_file.write_text(sby_text)
    status, seconds, failed = run_sby(sby_file, task, BUILD / "faults" / f"{fault}_run")
    ok = status == "FAIL"
    engine, depth = describe(sby_text, task)
    return ok, (f"{'PASS' if ok else 'FAIL'} fault {fault} on {name}: {status} (expected FAIL), "
                f"{engine}, {depth}, {seconds:.1f} s"
                + (f", {failed}" if failed else ""))


def main():
    for tool in ("sby", "yosys", "yices-smt2", "bitwuzla", "yosys-abc"):
        if not shutil.which(tool):
            print(f"FAIL: {tool} is not installed")
            return 1
    BUILD.mkdir(parents=True, exist_ok=True)
    selected = set(sys.argv[1:])

    jobs = []
    for name, tasks in PROOFS:
        if selected and name not in selected:
            continue
        for task in tasks:
            jobs.append((proof_job, (name, task)))
    for fault in FAULTS:
        if selected and fault[1] not in selected:
            continue
        jobs.append((fault_job, fault))

    print(f"formal: {len(jobs)} runs on {JOBS} jobs, limit {LIMIT} s each")
    start = time.monotonic()
    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=JOBS) as pool:
        futures = [pool.submit(function, *args) for function, args in jobs]
        for future in concurrent.futures.as_completed(futures):
            ok, line = future.result()
            print(line, flush=True)
            failures += 0 if ok else 1
    total = time.monotonic() - start
    if failures:
        print(f"formal: {failures} of {len(jobs)} failed, {total:.0f} s")
        return 1
    print(f"formal: all {len(jobs)} passed, {total:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
