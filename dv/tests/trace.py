#!/usr/bin/env python3
# ============================================================================
# trace.py : program build, emulation and memory-operation trace
# ============================================================================

import argparse
import pathlib
import random
import re
import shutil
import struct
import subprocess
import sys

# ----------------------------------------------------------------------------
# Build and run settings
# ----------------------------------------------------------------------------
CASES_DIR      = pathlib.Path(__file__).resolve().parent / "cases"
LINK_SCRIPT    = CASES_DIR / "link.ld"
ARCH_FLAGS     = ["-march=rv64imac", "-mabi=lp64"]
LINK_FLAGS     = ["-nostdlib", "-nostartfiles", "-static", "-Wl,--build-id=none"]
LOG_ITEMS      = "in_asm,exec,cpu,nochain"
RUN_TIMEOUT    = 120
DRAW_LINE      = re.compile(r"^#\s+draw\s+(\w+)\s+(range|choice)\s+(.+)$")
MEM_LINE_BYTES = 16
MASK_64        = (1 << 64) - 1

# AMO funct5 to function code (s_alloc_func encoding)
AMO_FUNCTIONS = {
    0x01: 0,   # swap
    0x00: 1,   # add
    0x0C: 2,   # and
    0x08: 3,   # or
    0x04: 4,   # xor
    0x10: 5,   # min
    0x14: 6,   # max
    0x18: 7,   # minu
    0x1C: 8,   # maxu
}
FUNCT5_LR   = 0x02
FUNCT5_SC   = 0x03

# FENCE.TSO fm, pred and succ fields
FENCE_TSO   = (0x8, 0x3, 0x3)

# Load funct3 to size and sign
LOAD_FORMS  = {0: (1, 1), 1: (2, 1), 2: (4, 1), 3: (8, 0), 4: (1, 0), 5: (2, 0), 6: (4, 0)}


class TraceError(Exception):
    pass


# ----------------------------------------------------------------------------
# Tools
# ----------------------------------------------------------------------------
def find_tool(name):
    path = shutil.which(name)
    if path is None:
        raise TraceError(f"{name} is not installed or not on PATH")
    return path


def draws(source, seed):
    """Values named by the program's '# draw' lines, drawn from the seed."""
    generator = random.Random(seed)
    values = {}
    for line in source.read_text().splitlines():
        match = DRAW_LINE.match(line.strip())
        if match is None:
            continue
        name, kind, text = match.groups()
        try:
            numbers = [int(word, 0) for word in text.split()]
        except ValueError:
            raise TraceError(f"{source.name}: draw of {name} has a value that is not a number")
        if kind == "range":
            if len(numbers) != 2 or numbers[0] > numbers[1]:
                raise TraceError(f"{source.name}: draw of {name} needs a low and a high value")
            values[name] = generator.randint(numbers[0], numbers[1])
        elif not numbers:
            raise TraceError(f"{source.name}: draw of {name} has no choices")
        else:
            values[name] = generator.choice(numbers)
    return values


def build(source, out_dir, gcc, defines):
    elf = out_dir / (source.stem + ".elf")
    macros = [f"-D{name}={value}" for name, value in defines.items()]
    command = [gcc, *ARCH_FLAGS, *LINK_FLAGS, *macros, "-T", str(LINK_SCRIPT), "-o", str(elf),
               str(source)]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise TraceError(f"build of {source} failed:\n{result.stderr}")
    return elf


def emulate(elf, log, qemu):
    command = [qemu, "-one-insn-per-tb", "-d", LOG_ITEMS, "-D", str(log), str(elf)]
    log.unlink(missing_ok=True)
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=RUN_TIMEOUT)
    except subprocess.TimeoutExpired:
        raise TraceError(f"{elf.name} did not exit within {RUN_TIMEOUT} s")
    if result.returncode != 0:
        raise TraceError(f"{elf.name} exited with status {result.returncode}")


# ----------------------------------------------------------------------------
# Initial data image
# ----------------------------------------------------------------------------
SHF_ALLOC     = 0x2
SHF_EXECINSTR = 0x4
SHT_NOBITS    = 8


def data_image(elf):
    blob = elf.read_bytes()
    if blob[:4] != b"\x7fELF" or blob[4] != 2 or blob[5] != 1:
        raise TraceError(f"{elf} is not a little-endian ELF64 file")
    shoff = struct.unpack_from("<Q", blob, 0x28)[0]
    shentsize, shnum = struct.unpack_from("<HH", blob, 0x3A)

    segments = []
    for i in range(shnum):
        fields = struct.unpack_from("<IIQQQQIIQQ", blob, shoff + i * shentsize)
        kind, flags, addr, offset, size = fields[1], fields[2], fields[3], fields[4], fields[5]
        if not flags & SHF_ALLOC or flags & SHF_EXECINSTR or size == 0:
            continue
        body = bytes(size) if kind == SHT_NOBITS else blob[offset:offset + size]
        segments.append((addr, body))
    return sorted(segments)


# ----------------------------------------------------------------------------
# Instruction decode
# ----------------------------------------------------------------------------
def sign(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def bits(word, high, low):
    return (word >> low) & ((1 << (high - low + 1)) - 1)


def decode(word, length):
    """Return a dict for a memory instruction, None for any other."""
    if length == 2:
        return decode_compressed(word)

    opcode = word & 0x7F
    rd     = bits(word, 11, 7)
    funct3 = bits(word, 14, 12)
    rs1    = bits(word, 19, 15)
    rs2    = bits(word, 24, 20)

    if opcode == 0x03:
        if funct3 not in LOAD_FORMS:
            raise TraceError(f"unknown load encoding {word:08x}")
        size, signed = LOAD_FORMS[funct3]
        return dict(kind="LOAD", rd=rd, rs1=rs1, offset=sign(word >> 20, 12), size=size, signed=signed)

    if opcode == 0x23:
        if funct3 > 3:
            raise TraceError(f"unknown store encoding {word:08x}")
        offset = sign((bits(word, 31, 25) << 5) | rd, 12)
        return dict(kind="STORE", rs1=rs1, rs2=rs2, offset=offset, size=1 << funct3)

    if opcode == 0x2F:
        if funct3 not in (2, 3):
            raise TraceError(f"atomic encoding {word:08x} is outside the A extension")
        funct5 = bits(word, 31, 27)
        op = dict(rd=rd, rs1=rs1, rs2=rs2, offset=0, size=1 << funct3,
                  signed=int(funct3 == 2), aq=bits(word, 26, 26), rl=bits(word, 25, 25))
        if funct5 == FUNCT5_LR:
            op["kind"] = "LR"
        elif funct5 == FUNCT5_SC:
            op.update(kind="SC", signed=0)
        elif funct5 in AMO_FUNCTIONS:
            op.update(kind="AMO", function=AMO_FUNCTIONS[funct5])
        else:
            raise TraceError(f"unknown atomic encoding {word:08x}")
        return op

    if opcode == 0x0F and funct3 == 0:
        fields = (bits(word, 31, 28), bits(word, 27, 24), bits(word, 23, 20))
        kind = "FENCE_TSO" if fields == FENCE_TSO else "FENCE"
        return dict(kind=kind, function=(fields[1] << 4) | fields[2])

    if opcode in (0x07, 0x27, 0x57):
        raise TraceError(f"floating-point or vector access {word:08x} is not traced")
    return None


def decode_compressed(word):
    quadrant = word & 0x3
    funct3   = bits(word, 15, 13)
    low_reg  = bits(word, 4, 2) + 8
    high_reg = bits(word, 9, 7) + 8

    # Register-based forms
    if quadrant == 0:
        word_offset   = (bits(word, 12, 10) << 3) | (bits(word, 6, 6) << 2) | (bits(word, 5, 5) << 6)
        double_offset = (bits(word, 12, 10) << 3) | (bits(word, 6, 5) << 6)
        if funct3 == 2:
            return dict(kind="LOAD", rd=low_reg, rs1=high_reg, offset=word_offset, size=4, signed=1)
        if funct3 == 3:
            return dict(kind="LOAD", rd=low_reg, rs1=high_reg, offset=double_offset, size=8, signed=0)
        if funct3 == 6:
            return dict(kind="STORE", rs1=high_reg, rs2=low_reg, offset=word_offset, size=4)
        if funct3 == 7:
            return dict(kind="STORE", rs1=high_reg, rs2=low_reg, offset=double_offset, size=8)
        if funct3 in (1, 4, 5):
            raise TraceError(f"compressed access {word:04x} is not traced")
        return None

    # Stack-pointer forms
    if quadrant == 2:
        rd  = bits(word, 11, 7)
        rs2 = bits(word, 6, 2)
        if funct3 == 2:
            offset = (bits(word, 12, 12) << 5) | (bits(word, 6, 4) << 2) | (bits(word, 3, 2) << 6)
            return dict(kind="LOAD", rd=rd, rs1=2, offset=offset, size=4, signed=1)
        if funct3 == 3:
            offset = (bits(word, 12, 12) << 5) | (bits(word, 6, 5) << 3) | (bits(word, 4, 2) << 6)
            return dict(kind="LOAD", rd=rd, rs1=2, offset=offset, size=8, signed=0)
        if funct3 == 6:
            offset = (bits(word, 12, 9) << 2) | (bits(word, 8, 7) << 6)
            return dict(kind="STORE", rs1=2, rs2=rs2, offset=offset, size=4)
        if funct3 == 7:
            offset = (bits(word, 12, 10) << 3) | (bits(word, 9, 7) << 6)
            return dict(kind="STORE", rs1=2, rs2=rs2, offset=offset, size=8)
        if funct3 in (1, 5):
            raise TraceError(f"compressed floating-point access {word:04x} is not traced")
    return None


# ----------------------------------------------------------------------------
# Register flow of other instructions, to follow addresses and data back to loads
# ----------------------------------------------------------------------------
NO_WRITE = (0, ())


def register_flow(word, length):
    """Return the destination and source registers of a non-memory instruction."""
    if length == 2:
        return compressed_flow(word)

    opcode = word & 0x7F
    rd     = bits(word, 11, 7)
    rs1    = bits(word, 19, 15)
    rs2    = bits(word, 24, 20)
    if opcode in (0x37, 0x17, 0x6F, 0x67):
        return rd, ()
    if opcode in (0x13, 0x1B):
        return rd, (rs1,)
    if opcode in (0x33, 0x3B):
        return rd, (rs1, rs2)
    if opcode == 0x73:
        return (rd, ()) if bits(word, 14, 12) != 0 else NO_WRITE
    if opcode in (0x63, 0x0F):
        return NO_WRITE
    raise TraceError(f"instruction {word:08x} is outside RV64IMAC")


def compressed_flow(word):
    quadrant = word & 0x3
    funct3   = bits(word, 15, 13)
    rd       = bits(word, 11, 7)
    rs2      = bits(word, 6, 2)
    low_reg  = bits(word, 4, 2) + 8
    high_reg = bits(word, 9, 7) + 8

    if quadrant == 0 and funct3 == 0:
        return low_reg, (2,)
    if quadrant == 1:
        if funct3 in (0, 1):
            return rd, (rd,)
        if funct3 == 2:
            return rd, ()
        if funct3 == 3:
            return (2, (2,)) if rd == 2 else (rd, ())
        if funct3 == 4:
            if bits(word, 11, 10) < 3:
                return high_reg, (high_reg,)
            return high_reg, (high_reg, low_reg)
        return NO_WRITE
    if quadrant == 2:
        if funct3 == 0:
            return rd, (rd,)
        if funct3 == 4:
            if rs2 == 0:
                return (1, ()) if bits(word, 12, 12) and rd != 0 else NO_WRITE
            return (rd, (rs2,)) if not bits(word, 12, 12) else (rd, (rd, rs2))
    raise TraceError(f"compressed instruction {word:04x} is outside RV64IMAC")


# ----------------------------------------------------------------------------
# Atomic memory function
# ----------------------------------------------------------------------------
def amo_result(function, old, operand, size):
    width = size * 8
    mask  = (1 << width) - 1
    old, operand = old & mask, operand & mask
    results = [
        operand,
        old + operand,
        old & operand,
        old | operand,
        old ^ operand,
        old if sign(old, width) <= sign(operand, width) else operand,
        old if sign(old, width) >= sign(operand, width) else operand,
        min(old, operand),
        max(old, operand),
    ]
    return results[function] & mask


def extend(value, size, signed):
    width = size * 8
    value &= (1 << width) - 1
    return sign(value, width) & MASK_64 if signed and width < 64 else value


# ----------------------------------------------------------------------------
# Log to trace
# ----------------------------------------------------------------------------
IN_LINE  = re.compile(r"^0x([0-9a-f]+):\s+([0-9a-f]+)\s")
PC_LINE  = re.compile(r"^\s*pc\s+([0-9a-f]+)")
REG_ITEM = re.compile(r"x(\d+)/\S+\s+([0-9a-f]+)")


def states(log):
    """Yield the pc and registers before every executed instruction."""
    encodings = {}
    pc, registers = None, None
    with open(log) as lines:
        for line in lines:
            match = IN_LINE.match(line)
            if match:
                text = match.group(2)
                encodings[int(match.group(1), 16)] = (int(text, 16), len(text) // 2)
                continue
            match = PC_LINE.match(line)
            if match:
                pc, registers = int(match.group(1), 16), {}
                continue
            if registers is None:
                continue
            for number, value in REG_ITEM.findall(line):
                registers[int(number)] = int(value, 16)
            if len(registers) == 32:
                yield pc, registers, encodings
                registers = None


def record(op, before, after, pc):
    kind = op["kind"]
    line = dict(kind=kind, vaddr=0, size=0, value=0, signed=0, function=0,
                aq=0, rl=0, data=0, written=0, pc=pc, addr_dep=-1, data_dep=-1,
                between=op["between"])
    if kind in ("FENCE", "FENCE_TSO"):
        line["function"] = op["function"]
        return line

    size = op["size"]
    mask = (1 << (size * 8)) - 1
    line.update(vaddr=(before[op["rs1"]] + op["offset"]) & MASK_64, size=size,
                signed=op.get("signed", 0), aq=op.get("aq", 0), rl=op.get("rl", 0),
                function=op.get("function", 0), addr_dep=op["addr_dep"],
                data_dep=op["data_dep"])

    if "rd" in op:
        if op["rd"] == 0:
            raise TraceError(f"{kind} at pc {pc:x} writes x0, so its value is not in the log")
        line["value"] = after[op["rd"]]
    if "rs2" in op:
        line["data"] = before[op["rs2"]] & mask

    if kind == "STORE":
        line["value"] = line["written"] = line["data"]
    elif kind == "SC" and line["value"] == 0:
        line["written"] = line["data"]
    elif kind == "AMO":
        line["written"] = amo_result(op["function"], line["value"], line["data"], size)
    return line


def memory_ops(log):
    """Yield memory ops in program order with the youngest load behind each operand.

    A register's source is the youngest load, LR, SC or AMO whose value reached it
    through any chain of other instructions, or -1. Each op also carries the count of
    other instructions executed since the memory op before it.
    """
    pending, executed, count, between = None, 0, 0, 0
    source = [-1] * 32
    for pc, registers, encodings in states(log):
        executed += 1
        if pending is not None:
            op, before, op_pc = pending
            yield record(op, before, registers, op_pc)
            pending = None
        if pc not in encodings:
            raise TraceError(f"no encoding logged for pc {pc:x}")
        op = decode(*encodings[pc])
        if op is None:
            rd, reads = register_flow(*encodings[pc])
            if rd != 0:
                source[rd] = max((source[r] for r in reads), default=-1)
            between += 1
            continue

        op["addr_dep"] = source[op["rs1"]] if "rs1" in op else -1
        op["data_dep"] = source[op["rs2"]] if "rs2" in op else -1
        op["between"]  = between
        between = 0
        if op.get("rd", 0) != 0:
            source[op["rd"]] = count
        count += 1
        if op["kind"] in ("FENCE", "FENCE_TSO"):
            yield record(op, registers, registers, pc)
        else:
            pending = (op, dict(registers), pc)
    if pending is not None:
        raise TraceError("log ends inside a memory instruction")
    if executed == 0:
        raise TraceError(f"{log} holds no register state")


def write_trace(name, segments, ops, path):
    count = 0
    with open(path, "w") as out:
        out.write(f"PROG {name}\n")
        for base, body in segments:
            for start in range(0, len(body), MEM_LINE_BYTES):
                chunk = " ".join(f"{byte:02x}" for byte in body[start:start + MEM_LINE_BYTES])
                out.write(f"MEM {base + start:016x} {chunk}\n")
        for count, op in enumerate(ops, 1):
            out.write(f"{count - 1} {op['kind']} {op['vaddr']:016x} {op['size']} {op['value']:016x} "
                      f"{op['signed']} {op['function']:02x} {op['aq']} {op['rl']} {op['data']:016x} "
                      f"{op['written']:016x} {op['pc']:016x} {op['addr_dep']} {op['data_dep']} "
                      f"{op['between']}\n")
        out.write(f"END {count}\n")
    return count


# ----------------------------------------------------------------------------
# Replay check
# ----------------------------------------------------------------------------
def read_trace(path):
    image, ops, end = {}, [], None
    with open(path) as lines:
        for line in lines:
            fields = line.split()
            if fields[0] == "MEM":
                base = int(fields[1], 16)
                for offset, byte in enumerate(fields[2:]):
                    image[base + offset] = int(byte, 16)
            elif fields[0] == "END":
                end = int(fields[1])
            elif fields[0] != "PROG":
                keys = ("index", "kind", "vaddr", "size", "value", "signed", "function",
                        "aq", "rl", "data", "written", "pc", "addr_dep", "data_dep", "between")
                if len(fields) != len(keys):
                    raise TraceError(f"{path.name}: {len(fields)} of {len(keys)} op fields")
                op = dict(zip(keys, fields))
                for key in keys[2:12]:
                    op[key] = int(op[key], 16)
                for key in ("index", "addr_dep", "data_dep", "between"):
                    op[key] = int(op[key])
                ops.append(op)
    return image, ops, end


def check(path):
    image, ops, end = read_trace(path)
    if end != len(ops):
        raise TraceError(f"{path.name}: END gives {end} ops, the trace holds {len(ops)}")
    reservation = None

    def load(op):
        address = op["vaddr"]
        missing = [a for a in range(address, address + op["size"]) if a not in image]
        if missing:
            raise TraceError(f"{path.name} op {op['index']}: reads {missing[0]:x} outside the image")
        raw = int.from_bytes(bytes(image[a] for a in range(address, address + op["size"])), "little")
        expected = extend(raw, op["size"], op["signed"])
        if expected != op["value"]:
            raise TraceError(f"{path.name} op {op['index']} {op['kind']} at {address:x}: "
                             f"trace {op['value']:016x}, replay {expected:016x}")
        return raw

    def store(op, value):
        for offset, byte in enumerate(value.to_bytes(op["size"], "little")):
            image[op["vaddr"] + offset] = byte

    for position, op in enumerate(ops):
        if op["index"] != position:
            raise TraceError(f"{path.name}: op {position} carries index {op['index']}")
        for key in ("addr_dep", "data_dep"):
            source = op[key]
            if source != -1 and not (0 <= source < position and
                                     ops[source]["kind"] in ("LOAD", "LR", "SC", "AMO")):
                raise TraceError(f"{path.name} op {position}: {key} {source} is no older load")
        if op["between"] < 0:
            raise TraceError(f"{path.name} op {position}: {op['between']} instructions before it")
        kind = op["kind"]
        if kind in ("LOAD", "LR"):
            load(op)
            if kind == "LR":
                reservation = (op["vaddr"], op["size"])
        elif kind == "STORE":
            store(op, op["data"])
        elif kind == "SC":
            if op["value"] == 0:
                if reservation != (op["vaddr"], op["size"]):
                    raise TraceError(f"{path.name} op {position}: SC succeeded without a reservation")
                store(op, op["data"])
            elif op["value"] != 1:
                raise TraceError(f"{path.name} op {position}: SC result {op['value']:x}")
            reservation = None
        elif kind == "AMO":
            old = load(op)
            written = amo_result(op["function"], old, op["data"], op["size"])
            if written != op["written"]:
                raise TraceError(f"{path.name} op {position}: AMO wrote {op['written']:x}, "
                                 f"replay {written:x}")
            store(op, written)
        elif kind not in ("FENCE", "FENCE_TSO"):
            raise TraceError(f"{path.name} op {position}: unknown kind {kind}")
    return len(ops)


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Build programs, run them and write memory traces.")
    parser.add_argument("programs", nargs="+", type=pathlib.Path,
                        help="assembly sources, or traces to check only")
    parser.add_argument("--out", type=pathlib.Path, default=pathlib.Path("build/prog"),
                        help="folder for the executable, log and trace")
    parser.add_argument("--check", action="store_true", help="replay every trace against its image")
    parser.add_argument("--seed", type=int, default=1,
                        help="seed of the values that a program draws")
    parser.add_argument("--gcc", default="riscv64-unknown-elf-gcc")
    parser.add_argument("--qemu", default="qemu-riscv64")
    parser.add_argument("--keep-log", action="store_true",
                        help="keep the simulator log of a program whose trace was written")
    args = parser.parse_args()

    try:
        for source in args.programs:
            if not source.is_file():
                raise TraceError(f"{source} does not exist")
            if source.suffix == ".trace":
                print(f"{source.stem}: {check(source)} ops, replay check passed")
                continue
            gcc, qemu = find_tool(args.gcc), find_tool(args.qemu)
            args.out.mkdir(parents=True, exist_ok=True)
            defines = draws(source, args.seed)
            if defines:
                drawn = " ".join(f"{name}={value}" for name, value in defines.items())
                print(f"{source.stem}: seed {args.seed} draws {drawn}")
            elf   = build(source, args.out, gcc, defines)
            log   = args.out / (source.stem + ".log")
            trace = args.out / (source.stem + ".trace")
            emulate(elf, log, qemu)
            count = write_trace(source.stem, data_image(elf), list(memory_ops(log)), trace)
            status = f"{count} ops"
            if args.check:
                check(trace)
                status += ", replay check passed"

            # The log of a long program runs to hundreds of megabytes, so only a
            # failed run or --keep-log leaves it on disk.
            if not args.keep_log:
                log.unlink()
            print(f"{source.stem}: {trace} ({status})")
    except TraceError as error:
        print(f"trace.py: error: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
