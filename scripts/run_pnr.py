#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# run_pnr.py: runs block layouts side by side within memory and threads
# ----------------------------------------------------------------------------
"""Lay out several blocks at once within a memory and a thread budget."""
import argparse
import os
import re
import signal
import subprocess
import sys
import time
from pathlib import Path

DEFAULT_COMMAND = "make pnr-{block} PNR_CORES_{block}={threads}"
MEMORY_RESERVE = 1.5
POLL_SECONDS = 0.2
STOP_SECONDS = 30
DRY_RUN = 3                     # exit status: nothing was laid out


class Block:
    def __init__(self, name, memory, threads, order):
        self.name = name
        self.memory = memory
        self.threads = threads
        self.order = order
        self.alone = ""
        self.process = None
        self.log = None
        self.start = None
        self.wall = None
        self.status = "not run"
        self.passed = False


# The signal handler only records the signal, and the scheduling loop stops
# the blocks, so that no block is left half started or half counted.
stop_signal = None


def on_signal(signum, frame):
    global stop_signal
    stop_signal = stop_signal or signum


def say(text):
    print(f"{time.strftime('%Y-%m-%d %H:%M:%S')} {text}", flush=True)


def plural(count, word):
    return f"{count} {word}{'' if count == 1 else 's'}"


def wall_time(seconds):
    seconds = int(round(seconds))
    return f"{seconds // 3600}:{seconds // 60 % 60:02d}:{seconds % 60:02d}"


# ============================================================================
# Arguments
# ============================================================================
def positive(kind, text, integer=False):
    try:
        value = int(text) if integer else float(text)
    except ValueError:
        value = None
    if value is None or not value > 0 or value == float("inf"):
        raise ValueError(f"{kind} '{text}' is not a positive {'integer' if integer else 'number'}")
    return value


def machine_memory():
    """MemTotal in GB (2^30 bytes) less the reserve."""
    try:
        text = Path("/proc/meminfo").read_text()
    except OSError as error:
        raise ValueError(f"no --memory given and /proc/meminfo unreadable: {error}") from error
    match = re.search(r"^MemTotal:\s+(\d+) kB$", text, re.MULTILINE)
    if not match:
        raise ValueError("no --memory given and no MemTotal line in /proc/meminfo")
    budget = int(match.group(1)) / 2**20 - MEMORY_RESERVE
    if budget <= 0:
        raise ValueError(f"MemTotal less {MEMORY_RESERVE} GB leaves no memory budget")
    return budget


def parse(argv):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0], allow_abbrev=False)
    parser.add_argument("--memory", metavar="GB",
                        help=f"memory budget (default: MemTotal less {MEMORY_RESERVE} GB)")
    parser.add_argument("--threads", metavar="N", help="thread budget (default: nproc)")
    parser.add_argument("--log-dir", metavar="DIR", required=True, help="one <block>.log each")
    parser.add_argument("--command", metavar="TEMPLATE", default=DEFAULT_COMMAND,
                        help="run with bash -c, {block} and {threads} substituted "
                             f"(default: {DEFAULT_COMMAND})")
    parser.add_argument("--dry-run", action="store_true", help="print the start order and run nothing")
    parser.add_argument("blocks", nargs="*", metavar="BLOCK=GB:THREADS")
    args = parser.parse_args(argv)

    try:
        args.memory = machine_memory() if args.memory is None else positive("--memory", args.memory)
        args.threads = (len(os.sched_getaffinity(0)) if args.threads is None
                        else positive("--threads", args.threads, integer=True))
        if not args.blocks:
            raise ValueError("no blocks given")
        if not args.command.strip():
            raise ValueError("empty --command")
        blocks, names = [], set()
        for order, text in enumerate(args.blocks):
            match = re.fullmatch(r"([\w.-]+)=([^:]*):(.*)", text)
            if not match:
                raise ValueError(f"'{text}' is not BLOCK=GB:THREADS")
            name = match.group(1)
            if name in names:
                raise ValueError(f"block {name} given twice")
            names.add(name)
            blocks.append(Block(name, positive(f"{name} memory", match.group(2)),
                                positive(f"{name} threads", match.group(3), integer=True), order))
    except ValueError as error:
        parser.error(str(error))
    args.blocks = blocks
    return args


# ============================================================================
# Scheduling
# ============================================================================
def start_order(blocks, memory, threads):
    order = sorted(blocks, key=lambda block: (-block.memory, block.order))
    for block in order:
        reasons = []
        if block.memory > memory:
            reasons.append(f"its {block.memory:g} GB exceed the memory budget of {memory:.1f} GB")
        if block.threads > threads:
            reasons.append(f"its {block.threads} threads exceed the thread budget of {threads}")
        block.alone = " and ".join(reasons)
    return order


def can_start(block, running, memory, threads):
    if block.alone or any(other.alone for other in running):
        return not running
    used_memory = sum(other.memory for other in running)
    used_threads = sum(other.threads for other in running)
    return used_memory + block.memory <= memory + 1e-9 and used_threads + block.threads <= threads


def launch(block, args):
    command = args.command.replace("{block}", block.name).replace("{threads}", str(block.threads))
    note = f", alone because {block.alone}" if block.alone else ""
    say(f"start {block.name} ({block.memory:g} GB, {plural(block.threads, 'thread')}){note}")
    block.start = time.monotonic()
    try:
        block.log = open(args.log_dir / f"{block.name}.log", "w")
        block.log.write(f"run_pnr: {command}\n")
        block.log.flush()
        block.process = subprocess.Popen(["bash", "-c", command], stdin=subprocess.DEVNULL,
                                         stdout=block.log, stderr=subprocess.STDOUT,
                                         start_new_session=True)
    except OSError as error:
        finish(block, f"not started ({error.strerror or error})", False)


def finish(block, status, passed):
    block.wall = time.monotonic() - block.start
    block.status = status
    block.passed = passed
    if block.log:
        block.log.close()
    say(f"end {block.name}: {status}, {wall_time(block.wall)}")


def exit_status(code):
    if code < 0:
        return f"killed by {signal.Signals(-code).name}", False
    return f"exit {code}", code == 0


def run(order, args):
    waiting = list(order)
    running = []
    while (waiting or running) and not stop_signal:
        for block in list(waiting):
            if not stop_signal and can_start(block, running, args.memory, args.threads):
                waiting.remove(block)
                launch(block, args)
                if block.process:
                    running.append(block)
        time.sleep(POLL_SECONDS)
        for block in list(running):
            code = block.process.poll()
            if code is not None:
                running.remove(block)
                finish(block, *exit_status(code))


# Each block runs in its own process group, so that the flow's make, its
# sub-makes and OpenROAD are stopped together.
def stop(blocks):
    running = []
    for block in blocks:
        if block.process and block.wall is None:
            code = block.process.poll()
            if code is None:
                running.append(block)
            else:
                finish(block, *exit_status(code))
    for block in running:
        say(f"stopping {block.name}")
        try:
            os.killpg(block.process.pid, signal.SIGTERM)
        except ProcessLookupError:
            pass
    deadline = time.monotonic() + STOP_SECONDS
    for block in running:
        try:
            block.process.wait(max(0.0, deadline - time.monotonic()))
        except subprocess.TimeoutExpired:
            pass
        try:
            os.killpg(block.process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
        block.process.wait()
        finish(block, "stopped", False)


# ============================================================================
# Output
# ============================================================================
def show_order(order, args):
    print(f"run_pnr: memory budget {args.memory:.1f} GB, {plural(args.threads, 'thread')}")
    print(f"{'start':>5}  {'block':<20} {'GB':>6} {'threads':>7}")
    for number, block in enumerate(order, 1):
        note = f"  alone, {block.alone}" if block.alone else ""
        print(f"{number:>5}  {block.name:<20} {block.memory:>6g} {block.threads:>7}{note}")


def show_table(order):
    print(f"{'block':<20} {'GB':>6} {'threads':>7} {'wall':>9}  status")
    for block in order:
        wall = wall_time(block.wall) if block.wall is not None else "-"
        state = "pass" if block.passed else f"FAIL, {block.status}"
        print(f"{block.name:<20} {block.memory:>6g} {block.threads:>7} {wall:>9}  {state}")


def main(argv):
    args = parse(argv)
    order = start_order(args.blocks, args.memory, args.threads)
    if args.dry_run:
        show_order(order, args)
        return DRY_RUN

    args.log_dir = Path(args.log_dir)
    try:
        args.log_dir.mkdir(parents=True, exist_ok=True)
    except OSError as error:
        print(f"run_pnr: cannot create {args.log_dir}: {error.strerror}", file=sys.stderr)
        return 2

    say(f"run_pnr: {plural(len(order), 'block')}, memory budget {args.memory:.1f} GB, "
        f"{plural(args.threads, 'thread')}, logs in {args.log_dir}")
    for stop_on in (signal.SIGINT, signal.SIGTERM, signal.SIGHUP):
        signal.signal(stop_on, on_signal)
    run(order, args)
    if stop_signal:
        name = signal.Signals(stop_signal).name
        say(f"run_pnr: {name}, stopping every running block")
        stop(order)

    show_table(order)
    failed = [block.name for block in order if not block.passed]
    if stop_signal:
        print(f"run_pnr: stopped by {name}, failed: {' '.join(failed)}")
        return 128 + stop_signal
    if failed:
        print(f"run_pnr: FAIL ({' '.join(failed)})")
        return 1
    print(f"run_pnr: passed ({plural(len(order), 'block')})")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
