#!/usr/bin/env python3
# =============================================================================
# gen_traces.py : builds the reference programs and writes their traces
# =============================================================================

import argparse
import os
import re
import shutil
import subprocess
import sys

# -----------------------------------------------------------------------------
# Programs, tools and limits
# -----------------------------------------------------------------------------
PROGRAMS = [
    "spill_fill",
    "rmw_loop",
    "list_walk",
    "late_data",
    "partial_overlap",
    "store_distance",
    "mixed",
]

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
SCRIPT = os.path.relpath(os.path.abspath(__file__), REPO)

CROSS = os.environ.get("CROSS", "riscv64-unknown-elf-")
SPIKE = os.environ.get("SPIKE", "spike")

ISA = "rv64im"
CFLAGS = ["-march=" + ISA, "-mabi=lp64", "-mcmodel=medany", "-nostdlib", "-nostartfiles"]

# Instruction limit and wall-clock limit of one simulator run
INSTRUCTION_LIMIT = 2000000
RUN_SECONDS = 300

# Stores that one thread can hold in the store queue
THREAD_STORE_LIMIT = 36

PHYSICAL_ADDRESS_BITS = 56
MASK64 = (1 << 64) - 1

COMMIT_RE = re.compile(r"^core\s+\d+:\s+\d\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)$")
REG_WRITE_RE = re.compile(r"\bx(\d+)\s+0x([0-9a-f]+)")
MEM_RE = re.compile(r"\bmem\s+0x([0-9a-f]+)(?:\s+0x([0-9a-f]+))?")

OPCODE_LOAD = 0x03
OPCODE_STORE = 0x23


class TraceError(Exception):
    pass


# -----------------------------------------------------------------------------
# Tool helpers
# -----------------------------------------------------------------------------
def run(command, **kwargs):
    result = subprocess.run(command, capture_output=True, text=True, **kwargs)
    if result.returncode != 0:
        raise TraceError("command failed (%d): %s\n%s%s" % (
            result.returncode, " ".join(command), result.stdout, result.stderr))
    return result.stdout


def require_tools():
    missing = [tool for tool in (CROSS + "gcc", CROSS + "nm", SPIKE, "dtc")
               if shutil.which(tool) is None]
    if missing:
        raise TraceError("missing tools: " + ", ".join(missing))


def tool_versions():
    gcc = run([CROSS + "gcc", "--version"]).splitlines()[0]
    spike_help = subprocess.run([SPIKE, "--help"], capture_output=True, text=True)
    spike = (spike_help.stdout + spike_help.stderr).strip().splitlines()[0]
    return gcc, spike


def symbols(elf):
    table = {}
    for line in run([CROSS + "nm", elf]).splitlines():
        fields = line.split()
        if len(fields) == 3:
            table[fields[2]] = int(fields[0], 16)
    for name in ("_start", "_text_end", "tohost"):
        if name not in table:
            raise TraceError("%s: symbol %s missing" % (elf, name))
    return table


# -----------------------------------------------------------------------------
# Build and simulate
# -----------------------------------------------------------------------------
def compile_command(name, elf):
    return [CROSS + "gcc"] + CFLAGS + ["-T", "link.ld", "-o", elf, "crt.S", name + ".S"]


def simulate_command(log, elf):
    return [SPIKE, "--isa=" + ISA, "-l", "--log-commits", "--log=" + log,
            "--instructions=%d" % INSTRUCTION_LIMIT, elf]


def build_and_simulate(name, build_dir):
    elf = os.path.join(build_dir, name + ".elf")
    log = os.path.join(build_dir, name + ".log")
    run(compile_command(name, elf), cwd=HERE)
    try:
        run(simulate_command(log, elf), timeout=RUN_SECONDS)
    except subprocess.TimeoutExpired:
        raise TraceError("%s: simulator ran past %d s" % (name, RUN_SECONDS))
    return elf, log


# -----------------------------------------------------------------------------
# Commit log to trace
# -----------------------------------------------------------------------------
def sign_extend(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def extend(value, size, signed):
    bits = 8 << size
    value &= (1 << bits) - 1
    if signed and bits < 64:
        value = sign_extend(value, bits) & MASK64
    return value


def convert(name, log, table):
    text_start, text_end, tohost = table["_start"], table["_text_end"], table["tohost"]
    registers = [0] * 32
    ops = []
    finished = False

    with open(log) as handle:
        for number, line in enumerate(handle, 1):
            if "exception" in line or "trap" in line:
                raise TraceError("%s:%d: trap in program: %s" % (log, number, line.strip()))
            match = COMMIT_RE.match(line)
            if not match:
                continue
            pc = int(match.group(1), 16)
            insn = int(match.group(2), 16)
            rest = match.group(3)
            writes = [(int(r), int(v, 16)) for r, v in REG_WRITE_RE.findall(rest)]
            memory = MEM_RE.search(rest)

            if memory and text_start <= pc < text_end:
                address = int(memory.group(1), 16)
                if address == tohost:
                    finished = True
                    break
                ops.append(decode(log, number, pc, insn, address, memory.group(2),
                                  registers, writes))
            elif memory and pc >= text_start:
                raise TraceError("%s:%d: memory op outside the program" % (log, number))

            for register, value in writes:
                if register != 0:
                    registers[register] = value

    if not finished:
        raise TraceError("%s: program did not reach its exit store" % name)
    return ops


def decode(log, number, pc, insn, address, logged_data, registers, writes):
    where = "%s:%d" % (log, number)
    opcode = insn & 0x7f
    funct3 = (insn >> 12) & 7
    rs1 = (insn >> 15) & 31

    if opcode == OPCODE_LOAD and funct3 != 7:
        kind = "L"
        size = funct3 & 3
        signed = 0 if funct3 >= 4 else 1
        offset = sign_extend(insn >> 20, 12)
        rd = (insn >> 7) & 31
        values = [value for register, value in writes if register == rd]
        if rd == 0 or len(values) != 1:
            raise TraceError("%s: load without exactly one logged destination" % where)
        data = values[0]
    elif opcode == OPCODE_STORE and funct3 <= 3:
        kind = "S"
        size = funct3
        signed = 0
        offset = sign_extend(((insn >> 25) << 5) | ((insn >> 7) & 31), 12)
        data = registers[(insn >> 20) & 31]
        if logged_data is None:
            raise TraceError("%s: store without logged data" % where)
        if int(logged_data, 16) != data & ((1 << (8 << size)) - 1):
            raise TraceError("%s: store data differs from its register" % where)
    else:
        raise TraceError("%s: memory op 0x%08x is not an integer load or store" % (where, insn))

    if (registers[rs1] + offset) & MASK64 != address:
        raise TraceError("%s: address differs from base plus offset" % where)
    if address % (1 << size) or address >> PHYSICAL_ADDRESS_BITS:
        raise TraceError("%s: address 0x%x misaligned or out of range" % (where, address))
    return (kind, pc, size, signed, address, data)


# -----------------------------------------------------------------------------
# Replay check and aliasing statistics
# -----------------------------------------------------------------------------
def replay(name, ops):
    """Check every load against a byte memory built from the trace alone."""
    writer = {}
    value = {}
    stores = 0
    counts = {"loads": 0, "stores": 0, "forward": 0, "partial": 0, "memory": 0}

    for index, (kind, pc, size, signed, address, data) in enumerate(ops):
        span = range(address, address + (1 << size))
        if kind == "S":
            for lane, byte in enumerate(span):
                writer[byte] = stores
                value[byte] = (data >> (8 * lane)) & 0xff
            stores += 1
            counts["stores"] += 1
            continue

        counts["loads"] += 1
        if any(byte not in value for byte in span):
            raise TraceError("%s: op %d loads a byte that no earlier store wrote" % (name, index))
        raw = sum(value[byte] << (8 * lane) for lane, byte in enumerate(span))
        if extend(raw, size, signed) != data:
            raise TraceError("%s: op %d value differs from the replayed stores" % (name, index))

        sources = {writer[byte] for byte in span}
        near = [source for source in sources if stores - source <= THREAD_STORE_LIMIT]
        if not near:
            counts["memory"] += 1
        elif len(sources) == 1:
            counts["forward"] += 1
        else:
            counts["partial"] += 1
    return counts


# -----------------------------------------------------------------------------
# Trace file
# -----------------------------------------------------------------------------
def trace_text(name, ops, counts, versions):
    gcc, spike = versions
    header = [
        "# Generated by %s from %s.S, do not edit; regenerate with: python3 %s %s"
        % (SCRIPT, name, SCRIPT, name),
        "# Simulator: %s; %s"
        % (spike, " ".join(simulate_command(name + ".log", name + ".elf"))),
        "# Compiler: %s; %s" % (gcc, " ".join(compile_command(name, name + ".elf"))),
        "# Fields: kind pc size signed address data",
        "# Ops %d, loads %d, stores %d; loads by youngest writers within %d stores: "
        "forward %d, partial %d, memory %d"
        % (len(ops), counts["loads"], counts["stores"], THREAD_STORE_LIMIT,
           counts["forward"], counts["partial"], counts["memory"]),
    ]
    body = ["%s %x %d %d %x %016x" % op for op in ops]
    return "\n".join(header + body) + "\n"


def comparable(text):
    return [line for line in text.splitlines()
            if not line.startswith(("# Simulator", "# Compiler"))]


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Build the reference programs and write traces")
    parser.add_argument("names", nargs="*", help="programs (default: all)")
    parser.add_argument("--out", default=HERE, help="trace folder")
    parser.add_argument("--build", default=os.path.join(REPO, "build", "cases"),
                        help="folder for objects and logs")
    parser.add_argument("--check", action="store_true",
                        help="compare with the traces in --out instead of writing")
    args = parser.parse_args()

    names = args.names or PROGRAMS
    unknown = [name for name in names if name not in PROGRAMS]
    if unknown:
        print("gen_traces: unknown program: " + ", ".join(unknown), file=sys.stderr)
        return 2

    try:
        require_tools()
        versions = tool_versions()
    except TraceError as error:
        print("gen_traces: " + str(error), file=sys.stderr)
        return 1

    # The compiler runs in this folder, so a relative build folder is made absolute
    args.build = os.path.abspath(args.build)
    os.makedirs(args.build, exist_ok=True)
    failed = 0
    for name in names:
        try:
            elf, log = build_and_simulate(name, args.build)
            ops = convert(name, log, symbols(elf))
            counts = replay(name, ops)
            text = trace_text(name, ops, counts, versions)
        except TraceError as error:
            print("gen_traces: FAIL %s: %s" % (name, error), file=sys.stderr)
            failed += 1
            continue

        path = os.path.join(args.out, name + ".trace")
        if args.check:
            try:
                with open(path) as handle:
                    committed = handle.read()
            except OSError as error:
                print("gen_traces: FAIL %s: %s" % (name, error), file=sys.stderr)
                failed += 1
                continue
            if comparable(committed) != comparable(text):
                print("gen_traces: FAIL %s: differs from %s" % (name, path), file=sys.stderr)
                failed += 1
                continue
        else:
            with open(path, "w") as handle:
                handle.write(text)

        print("gen_traces: %-16s ops %5d  loads %5d  stores %5d  forward %5d  partial %4d  "
              "memory %4d  bytes %7d"
              % (name, len(ops), counts["loads"], counts["stores"], counts["forward"],
                 counts["partial"], counts["memory"], len(text)))

    verb = "checked" if args.check else "written"
    print("gen_traces: %d %s, %d failed" % (len(names) - failed, verb, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
