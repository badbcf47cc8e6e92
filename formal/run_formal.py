#!/usr/bin/env python3
"""Run the formal proofs, then each planted fault against its proof."""

import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
FORMAL = ROOT / "formal"
BUILD = Path(os.environ.get("QTM_FORMAL_BUILD", ROOT / "build" / "formal"))
JOBS = int(os.environ.get("QTM_FORMAL_JOBS", min(2, len(os.sched_getaffinity(0)) or 2)))
LIMIT = int(os.environ.get("QTM_FORMAL_TIMEOUT", "900"))

# Proofs and their tasks, the longest first; every one must pass
PROOFS = [
    ("replicator", ["bmc", "cover"]),
    ("tx_entries", ["prove", "cover"]),
    ("voter", ["bmc", "cover"]),
    ("tx_ack_once", ["prove", "cover"]),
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
    ("tx_alloc_offer_loaded", "tx_entries", "prove", "rtl/fabric_tx/qtm_tx_alloc.sv",
     "assign alloc_entry_next_o = load_i ? next_entry_kept : next_entry;",
     "assign alloc_entry_next_o = next_entry;"),
    ("tx_alloc_count_reset_short", "tx_entries", "prove", "rtl/fabric_tx/qtm_tx_alloc.sv",
     "free_count_q  <= (TxEntryWidth + 1)'(TxEntries);",
     "free_count_q  <= (TxEntryWidth + 1)'(8);"),
    ("tx_entries_ack_unmarked", "tx_ack_once", "prove", "rtl/fabric_tx/qtm_tx_entries.sv",
     "ent_acked_q[i] <= 1'b1;", "ent_acked_q[i] <= 1'b0;"),
    ("tx_action_resend_acked", "tx_ack_once", "prove", "rtl/fabric_tx/qtm_tx_action.sv",
     "if (c1_acked) begin", "if (c1_acked && !done_i) begin"),
    ("tx_action_ack_race", "tx_ack_once", "prove", "rtl/fabric_tx/qtm_tx_action.sv",
     "assign c1_ack_ahead = (ack_ahead_i & c1_select_q) != '0;", "assign c1_ack_ahead = 1'b0;"),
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

# Proofs by k-induction whose faults show only past the base case's depth, so their faults
# are run as bounded checks of FAULT_DEPTH steps too
INDUCTION_PROOFS = {"tx_entries", "tx_ack_once"}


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
    """Run one task; return its status, wall seconds, CPU seconds and first failed assertion."""
    if workdir.exists():
        shutil.rmtree(workdir)
    workdir.parent.mkdir(parents=True, exist_ok=True)
    command = ["sby", "-f", "-d", str(workdir), str(sby_file)]
    if task:
        command.append(task)
    log_path = workdir.parent / (workdir.name + ".log")
    start = time.monotonic()

    # Wait with wait4, so that the CPU time of the run and of every tool below it is known
    with open(log_path, "w") as log_file:
        process = subprocess.Popen(command, cwd=sby_file.parent, stdout=log_file,
                                   stderr=subprocess.STDOUT, start_new_session=True,
                                   env=dict(os.environ, TMPDIR="/tmp"))
        expired = threading.Event()

        def stop():
            expired.set()
            os.killpg(process.pid, signal.SIGKILL)

        timer = threading.Timer(LIMIT, stop)
        timer.start()
        _, code, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(code)
    seconds = time.monotonic() - start
    cpu = usage.ru_utime + usage.ru_stime
    if expired.is_set():
        return "TIMEOUT", seconds, cpu, ""
    log = log_path.read_text()
    match = re.search(r"DONE \((\w+), rc=\d+\)", log)
    status = match.group(1) if match else "ERROR"
    failed = re.findall(r"failed assertion (\S+ at \S+)", log)
    return status, seconds, cpu, failed[0] if failed else ""


def copied_sby(name, changes, copy_dir):
    """Write copies of the changed files and an sby file that reads them; None if a change
    does not apply once."""
    copy_dir.mkdir(parents=True, exist_ok=True)
    sby_text = (FORMAL / f"{name}.sby").read_text()
    head, files = sby_text.split("[files]\n", 1)
    listed = [line.strip() for line in files.splitlines() if line.strip()]
    copies = {}
    for path, old, new in changes:
        source = ROOT / path
        relative = os.path.relpath(source, FORMAL)
        text = (copies[relative].read_text() if relative in copies else source.read_text())
        if text.count(old) != 1 or listed.count(relative) != 1:
            return None
        copy = copy_dir / source.name
        copy.write_text(text.replace(old, new))
        copies[relative] = copy
    absolute = [str(copies[line]) if line in copies else str((FORMAL / line).resolve())
                for line in listed]
    return head + "[files]\n" + "\n".join(absolute) + "\n"


def proof_job(name, task):
    label = f"{name}_{task}" if task else name
    sby_file = FORMAL / f"{name}.sby"
    engine, depth = describe(sby_file.read_text(), task)
    status, seconds, cpu, failed = run_sby(sby_file, task, BUILD / label)
    ok = status == "PASS"
    detail = f"{engine}, {depth}, {seconds:.1f} s, CPU {cpu:.1f} s"
    if not ok and failed:
        detail += f", {failed}"
    return ok, cpu, f"{'PASS' if ok else 'FAIL'} {label}: {status}, {detail}"


def fault_job(fault, name, task, path, old, new):
    """Apply a fault to a copy and run the proof as a bounded check."""
    copy_dir = BUILD / "faults" / fault
    sby_text = copied_sby(name, [(path, old, new)], copy_dir)
    if sby_text is None:
        return False, 0.0, f"FAIL fault {fault}: its text or file is not found once for {name}.sby"

    # Make it a bounded check with traces
    if "abc pdr" in sby_text or name in INDUCTION_PROOFS:
        sby_text = re.sub(r"\[options\]\n(.*?)\n\n",
                          f"[options]\nmode bmc\ndepth {FAULT_DEPTH}\n\n", sby_text, flags=re.S)
    if "abc " in sby_text:
        sby_text = re.sub(r"\[engines\]\n(.*?)\n\n", "[engines]\nsmtbmc yices\n\n", sby_text,
                          flags=re.S)
    sby_file = copy_dir / f"{name}.sby"
    sby_file.write_text(sby_text)
    status, seconds, cpu, failed = run_sby(sby_file, task, BUILD / "faults" / f"{fault}_run")
    ok = status == "FAIL"
    engine, depth = describe(sby_text, task)
    return ok, cpu, (f"{'PASS' if ok else 'FAIL'} fault {fault} on {name}: {status} (expected FAIL), "
                     f"{engine}, {depth}, {seconds:.1f} s, CPU {cpu:.1f} s"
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
    cpu_total = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=JOBS) as pool:
        futures = [pool.submit(function, *args) for function, args in jobs]
        for future in concurrent.futures.as_completed(futures):
            ok, cpu, line = future.result()
            print(line, flush=True)
            failures += 0 if ok else 1
            cpu_total += cpu
    total = time.monotonic() - start
    summary = f"wall {total:.0f} s, CPU {cpu_total:.0f} s on {JOBS} jobs"
    if failures:
        print(f"formal: {failures} of {len(jobs)} failed, {summary}")
        return 1
    print(f"formal: all {len(jobs)} passed, {summary}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
