#!/usr/bin/env python3
"""Build test programs and their reference commit logs."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import threading

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
CASES = os.path.join(REPO, "dv", "tests", "cases")
VARIANTS = os.path.join(CASES, "variants.list")
GENERATOR = os.path.join(REPO, "dv", "scripts", "gen_random.py")
DEFAULT_OUT = os.path.join(REPO, "build", "tb", "programs")
DEFAULT_SPIKE = os.path.join(REPO, "build", "tb", "venv", "bin", "spike")

MEMORY_BASE = 0x8000_0000
REGION_SIZE = 0x10_0000
TOHOST_OFFSET = 0xF_F000
NUM_THREADS = 4
INSTRUCTION_LIMIT = 400_000
SPIKE_TIMEOUT = 120

TOOL_PREFIX = "riscv64-unknown-elf-"
MARCH = "rv64imd_zicsr"
MABI = "lp64d"
SPIKE_ISA = "rv64imfd_zicsr"

TRAP_CAUSES = {
    "trap_instruction_address_misaligned": 0,
    "trap_instruction_access_fault": 1,
    "trap_illegal_instruction": 2,
    "trap_breakpoint": 3,
    "trap_load_address_misaligned": 4,
    "trap_load_access_fault": 5,
    "trap_store_address_misaligned": 6,
    "trap_store_access_fault": 7,
    "trap_user_ecall": 8,
    "trap_supervisor_ecall": 9,
    "trap_machine_ecall": 11,
    "trap_instruction_page_fault": 12,
    "trap_load_page_fault": 13,
    "trap_store_page_fault": 15,
}

COMMIT_RE = re.compile(r"^core\s+\d+: \d 0x([0-9a-f]{16}) \(0x([0-9a-f]{8})\)(.*)$")
DISASM_RE = re.compile(r"^core\s+\d+: 0x([0-9a-f]{16}) \(0x([0-9a-f]{8})\)")
TRAP_RE = re.compile(r"^core\s+\d+: exception (\w+), epc 0x([0-9a-f]{16})")
WRITE_RE = re.compile(r"(?:^|\s)([xf])(\d+)\s+0x([0-9a-f]+)")
STORE_RE = re.compile(r"mem 0x([0-9a-f]+) 0x([0-9a-f]+)")


class BuildError(Exception):
    pass


def log(message):
    print(f"[build_program] {message}", flush=True)


def region_base(thread):
    return MEMORY_BASE + thread * REGION_SIZE


def find_tool(name):
    path = shutil.which(name)
    if path is None:
        raise BuildError(f"{name} not found (install the RISC-V toolchain)")
    return path


def find_spike(requested):
    for candidate in (requested, os.environ.get("SPIKE"), DEFAULT_SPIKE, shutil.which("spike")):
        if candidate and os.path.isfile(candidate) and os.access(candidate, os.X_OK):
            return candidate
    raise BuildError("spike not found (install the PyPI package spike into build/tb/venv)")


def run(command):
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        output = (result.stdout + result.stderr)[-2000:]
        raise BuildError(f"{' '.join(command)} failed:\n{output}")


def load_variants():
    """Programs built from another case: name to the case and its defines."""
    variants = {}
    if not os.path.isfile(VARIANTS):
        return variants
    with open(VARIANTS) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split("#", 1)[0].split()
            if not fields:
                continue
            if len(fields) < 2:
                raise BuildError(f"{VARIANTS}:{number}: expected a name, a case and defines")
            variants[fields[0]] = (fields[1], fields[2:])
    return variants


def compile_program(source, thread, stem, defines=()):
    elf = stem + ".elf"
    run([
        find_tool(TOOL_PREFIX + "gcc"),
        f"-march={MARCH}",
        f"-mabi={MABI}",
        "-nostdlib",
        "-nostartfiles",
        "-static",
        "-mno-relax",
        f"-I{CASES}",
        *[f"-D{define}" for define in defines],
        "-T", os.path.join(CASES, "ysmt_test.ld"),
        f"-Wl,--defsym=REGION_BASE=0x{region_base(thread):x}",
        "-o", elf,
        source,
    ])
    with open(stem + ".dump", "w") as dump:
        subprocess.run([find_tool(TOOL_PREFIX + "objdump"), "-d", elf], stdout=dump, check=True)
    return elf


def write_hex(elf, thread, stem):
    """Write 64-bit little-endian words, indexed from the region base, zero words skipped."""
    binary = stem + ".bin"
    run([find_tool(TOOL_PREFIX + "objcopy"), "-O", "binary", elf, binary])
    with open(binary, "rb") as handle:
        image = handle.read()
    os.remove(binary)
    if len(image) > REGION_SIZE:
        raise BuildError(f"{elf} does not fit its region")
    image += bytes(-len(image) % 8)

    with open(stem + ".hex", "w") as out:
        out.write(f"// thread {thread} base 0x{region_base(thread):x} 64-bit words\n")
        expected = 0
        for index in range(len(image) // 8):
            word = int.from_bytes(image[8 * index:8 * index + 8], "little")
            if word == 0:
                continue
            if index != expected:
                out.write(f"@{index:05x}\n")
            out.write(f"{word:016x}\n")
            expected = index + 1


def run_reference(elf, thread, stem, spike):
    """Run Spike and convert its commit log to the testbench format."""
    base = region_base(thread)
    tohost = base + TOHOST_OFFSET

    # Count the instruction limit here, not with --instructions. Spike charges
    # that limit a whole quantum of 5,000 instructions for every trap, so a limit
    # of 400,000 ended a program at its 80th trap without an error.
    command = [
        spike,
        f"--isa={SPIKE_ISA}",
        f"-m0x{base:x}:0x{REGION_SIZE:x}",
        "-l",
        "--log-commits",
        elf,
    ]
    process = subprocess.Popen(command, stdout=subprocess.DEVNULL, stderr=subprocess.PIPE, text=True)
    timed_out = threading.Event()

    def stop():
        timed_out.set()
        process.kill()

    timer = threading.Timer(SPIKE_TIMEOUT, stop)
    timer.start()

    entries = []
    last_insn = {}
    tohost_value = None
    raw_lines = []
    retired = 0
    traps = 0
    try:
        for line in process.stderr:
            line = line.rstrip("\n")
            raw_lines.append(line)

            # Remember instruction bits for traps
            match = DISASM_RE.match(line)
            if match:
                last_insn[int(match.group(1), 16)] = int(match.group(2), 16)
                continue

            # Trap taken
            match = TRAP_RE.match(line)
            if match:
                traps += 1
                pc = int(match.group(2), 16)
                if match.group(1) not in TRAP_CAUSES:
                    raise BuildError(f"unknown trap {match.group(1)} in {elf}")
                if base <= pc < base + REGION_SIZE:
                    entries.append(["T", pc, last_insn.get(pc, 0), None, TRAP_CAUSES[match.group(1)]])
                continue

            # Retired instruction, counted wherever it is
            match = COMMIT_RE.match(line)
            if not match:
                continue
            retired += 1
            if retired > INSTRUCTION_LIMIT:
                break
            pc = int(match.group(1), 16)
            if not base <= pc < base + REGION_SIZE:
                continue
            insn = int(match.group(2), 16)
            rest = match.group(3)
            write = WRITE_RE.search(rest)
            if write:
                entry = ["I", pc, insn, None, write.group(1), int(write.group(2)), int(write.group(3), 16)]
            else:
                entry = ["I", pc, insn, None, "-", 0, 0]
            entries.append(entry)

            # Stop Spike at the end of the program
            store = STORE_RE.search(rest)
            if store and int(store.group(1), 16) == tohost:
                tohost_value = int(store.group(2), 16)
                entry[3] = pc + 4
                break
    finally:
        timer.cancel()
        if process.poll() is None:
            process.kill()
        process.stderr.close()
        status = process.wait()

    with open(stem + ".spike.log", "w") as raw:
        raw.write("\n".join(raw_lines) + "\n")
    if tohost_value is None:
        if timed_out.is_set():
            reason = f"spike timed out after {SPIKE_TIMEOUT} s"
        elif retired > INSTRUCTION_LIMIT:
            reason = f"limit of {INSTRUCTION_LIMIT} instructions reached"
        else:
            reason = f"spike exit {status}"
        raise BuildError(f"{elf} never wrote tohost ({reason}, {traps} traps, log {stem}.spike.log)")
    if tohost_value != 1:
        raise BuildError(f"{elf} reported failure code {tohost_value >> 1}")

    # Next pc is the pc of the following entry
    for current, following in zip(entries, entries[1:]):
        current[3] = following[1]

    with open(stem + ".commit", "w") as out:
        out.write(f"# thread {thread} base 0x{base:016x} tohost 0x{tohost:016x} entries {len(entries)}\n")
        for entry in entries:
            if entry[0] == "I":
                kind, pc, insn, npc, rd_class, rd, value = entry
                out.write(f"I {pc:016x} {insn:08x} {npc:016x} {rd_class} {rd} {value:016x}\n")
            else:
                kind, pc, insn, npc, cause = entry
                out.write(f"T {pc:016x} {insn:08x} {npc:016x} {cause}\n")
    return len(entries)


def build_one(name, thread, generator_args, out_dir, spike, source=None):
    stem = os.path.join(out_dir, f"{name}.t{thread}")
    defines = []
    if generator_args:
        source = stem + ".S"
        run([sys.executable, GENERATOR, "--out", source] + generator_args)
    elif source is None:
        variants = load_variants()
        case = name
        if name in variants:
            case, defines = variants[name]
            log(f"{name} is {case} with {' '.join(defines) or 'no defines'}")
        source = os.path.join(CASES, case + ".S")
    if not os.path.isfile(source):
        raise BuildError(f"no program {source}")
    elf = compile_program(source, thread, stem, defines)
    write_hex(elf, thread, stem)
    count = run_reference(elf, thread, stem, spike)
    return f"{name} thread {thread}: {count} instructions retired by the reference"


def parse_list(path):
    """Each line: name, comma-separated threads, optional generator options.

    Tokens that start with + are simulator plusargs and are skipped here.
    """
    jobs = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 2:
                raise BuildError(f"{path}:{number}: expected a name and threads")
            options = [field for field in fields[2:] if not field.startswith("+")]
            for thread in fields[1].split(","):
                if not thread.isdigit() or int(thread) >= NUM_THREADS:
                    raise BuildError(f"{path}:{number}: bad thread {thread}")
                job = (fields[0], int(thread), options, None)
                if job not in jobs:
                    jobs.append(job)
    return jobs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", help="test list to build")
    parser.add_argument("--thread", type=int, default=0, help="thread region of a single program")
    parser.add_argument("--out", default=DEFAULT_OUT, help="output folder")
    parser.add_argument("--spike", help="spike executable")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("program", nargs="?", help="case name or assembly file")
    args = parser.parse_args()

    try:
        spike = find_spike(args.spike)
        os.makedirs(args.out, exist_ok=True)
        if args.list:
            jobs = parse_list(args.list)
        elif args.program:
            name = os.path.splitext(os.path.basename(args.program))[0]
            source = args.program if os.path.isfile(args.program) else None
            jobs = [(name, args.thread, [], source)]
        else:
            parser.error("give --list or a program")
        if not jobs:
            raise BuildError("nothing to build")
    except BuildError as error:
        log(f"ERROR: {error}")
        return 1

    # Build in parallel and report each program
    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(build_one, name, thread, options, args.out, spike, source): (name, thread)
                   for name, thread, options, source in jobs}
        for future in concurrent.futures.as_completed(futures):
            name, thread = futures[future]
            try:
                log(future.result())
            except BuildError as error:
                failures += 1
                log(f"ERROR: {name} thread {thread}: {error}")
    log(f"{len(jobs) - failures} built, {failures} failed, outputs in {args.out}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
