#!/usr/bin/env python3
"""Assembler for the Oruro-WS instruction set.

Reads one assembly file and writes a test image: code words, memory words and
the launch, configuration and expectation lines that the model and the harness
read.
"""

import argparse
import random
import re
import sys

HINT_FAR = 7
HINT_MAX_DISTANCE = 6

# opcode, format
OPCODES = {
    "NOP": (0x00, "none"),
    "BSSY": (0x01, "b"),
    "BRA": (0x02, "off"),
    "BRX": (0x03, "a"),
    "BSYNC": (0x04, "b"),
    "BAR": (0x05, "none"),
    "EXIT": (0x06, "none"),
    "YIELD": (0x07, "none"),
    "IADD": (0x10, "r2"),
    "ISUB": (0x11, "r2"),
    "AND": (0x12, "r2"),
    "OR": (0x13, "r2"),
    "XOR": (0x14, "r2"),
    "SHL": (0x15, "r2"),
    "SHR": (0x16, "r2"),
    "SRA": (0x17, "r2"),
    "IMIN": (0x18, "r2"),
    "IMAX": (0x19, "r2"),
    "MOV": (0x1A, "r1"),
    "SEL": (0x1B, "sel"),
    "ISETP": (0x1C, "p2"),
    "IABS": (0x1D, "r1"),
    "MOVHI": (0x1E, "di"),
    "S2R": (0x1F, "s2r"),
    "IADDI": (0x20, "ri"),
    "ANDI": (0x22, "ri"),
    "ORI": (0x23, "ri"),
    "XORI": (0x24, "ri"),
    "SHLI": (0x25, "ri"),
    "SHRI": (0x26, "ri"),
    "SRAI": (0x27, "ri"),
    "IMINI": (0x28, "ri"),
    "IMAXI": (0x29, "ri"),
    "MOVI": (0x2A, "di"),
    "ISETPI": (0x2C, "p1i"),
    "IMUL": (0x30, "r2"),
    "IMAD": (0x31, "r3"),
    "IMULHI": (0x32, "r2"),
    "FADD": (0x33, "r2"),
    "FMUL": (0x34, "r2"),
    "FFMA": (0x35, "r3"),
    "FSETP": (0x36, "p2"),
    "F2I": (0x37, "r1"),
    "I2F": (0x38, "r1"),
    "IMULI": (0x39, "ri"),
    "RCP": (0x40, "r1"),
    "SQRT": (0x41, "r1"),
    "SIN": (0x42, "r1"),
    "COS": (0x43, "r1"),
    "EX2": (0x44, "r1"),
    "LG2": (0x45, "r1"),
    "VADD8": (0x50, "r2"),
    "VSUB8": (0x51, "r2"),
    "VADD16": (0x52, "r2"),
    "VSUB16": (0x53, "r2"),
    "VADDS16": (0x54, "r2"),
    "VSUBS16": (0x55, "r2"),
    "VABSD8": (0x56, "r2"),
    "VMIN8": (0x57, "r2"),
    "VMAX8": (0x58, "r2"),
    "VAVG8": (0x59, "r2"),
    "VMUL16": (0x5A, "r2"),
    "LD": (0x60, "ld"),
    "ST": (0x61, "st"),
}

COMPARE_CODES = {"EQ": 0, "NE": 1, "LT": 2, "LE": 3, "GT": 4, "GE": 5, "LTU": 6, "GEU": 7}
SPECIAL_REGS = {"LANEID": 0, "WARPID": 1}
CONVERGENCE_BARRIERS = 16
# a BSYNC or YIELD can hand the warp to other threads, so the next instruction the warp runs is unknown
FLOW_BREAK = {"BRA", "BRX", "BSYNC", "EXIT", "YIELD"}
LAUNCH_KEYS = {"warp", "count", "cta", "barrier", "cta_warps", "entry", "mask", "regs", "reg_base", "force", "join",
               "watchdog"}


class AsmError(Exception):
    pass


class Inst:
    """One instruction or raw word, before encoding."""

    def __init__(self, line_no, text, mnemonic, operands, guard, negate, addr):
        self.line_no = line_no
        self.text = text
        self.mnemonic = mnemonic
        self.operands = operands
        self.guard = guard
        self.negate = negate
        self.addr = addr
        self.raw = None
        self.func = 0
        self.dst = None
        self.pdst = None
        self.srcs = {}
        self.imm = None
        self.pred_src = None
        self.selector = None
        self.barrier = None


def parse_int(text, symbols):
    text = text.strip()
    if not re.fullmatch(r"[A-Za-z0-9_+\-*/()<>&|~ .x]+", text):
        raise AsmError(f"bad expression '{text}'")
    try:
        return int(eval(text, {"__builtins__": {}}, dict(symbols)))
    except NameError as err:
        raise AsmError(f"unknown symbol in '{text}': {err}") from err
    except SyntaxError as err:
        raise AsmError(f"bad expression '{text}'") from err


def reg_index(text):
    match = re.fullmatch(r"[rR](\d+)", text.strip())
    if not match or int(match.group(1)) > 255:
        raise AsmError(f"expected a register, got '{text}'")
    return int(match.group(1))


def pred_index(text):
    text = text.strip().upper()
    if text == "PT":
        return 7
    match = re.fullmatch(r"P(\d)", text)
    if not match or int(match.group(1)) > 7:
        raise AsmError(f"expected a predicate, got '{text}'")
    return int(match.group(1))


def split_operands(text):
    parts, depth, current = [], 0, ""
    for char in text:
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
        if char == "," and depth == 0:
            parts.append(current.strip())
            current = ""
        else:
            current += char
    if current.strip():
        parts.append(current.strip())
    return parts


def parse_address(text, symbols):
    match = re.fullmatch(r"\[\s*([rR]\d+)\s*(?:([+-])\s*(.+))?\]", text.strip())
    if not match:
        raise AsmError(f"expected [rN + offset], got '{text}'")
    offset = 0
    if match.group(3):
        offset = parse_int(match.group(3), symbols)
        if match.group(2) == "-":
            offset = -offset
    return reg_index(match.group(1)), offset


def barrier_index(text):
    match = re.fullmatch(r"[bB](\d+)", text.strip())
    if not match or int(match.group(1)) >= CONVERGENCE_BARRIERS:
        raise AsmError(f"expected a convergence barrier B0 to B15, got '{text}'")
    return int(match.group(1))


def check_imm16(value, inst):
    if not -0x8000 <= value <= 0xFFFF:
        raise AsmError(f"immediate {value} does not fit in 16 bits: {inst.text}")
    return value & 0xFFFF


class Assembler:
    def __init__(self):
        self.insts = []
        self.symbols = {}
        self.memory = []
        self.directives = []
        self.location = 0
        self.data_location = None

    # macros: .macro NAME a, b ... .endm, with \a for an argument and \@ for a unique count
    def expand(self, lines):
        self.macros, self.macro_count = {}, 0
        recording, plain = None, []
        for line_no, raw in enumerate(lines, 1):
            text = raw.split("#", 1)[0].split("//", 1)[0].strip()
            if recording is not None:
                if text == ".endm":
                    recording = None
                else:
                    self.macros[recording][1].append(text)
                continue
            if text.startswith(".macro"):
                head = text[len(".macro"):].strip()
                name, _, params = head.partition(" ")
                self.macros[name.upper()] = ([item.strip() for item in params.split(",") if item.strip()], [])
                recording = name.upper()
                continue
            plain.append((line_no, text))
        if recording is not None:
            raise AsmError(f"macro {recording} has no .endm")
        return self.substitute(plain, 0)

    def substitute(self, lines, depth):
        if depth > 8:
            raise AsmError("macros nested too deeply")
        expanded = []
        for line_no, text in lines:
            head, _, rest = text.partition(" ")
            if head.upper() not in self.macros:
                expanded.append((line_no, text))
                continue
            params, body = self.macros[head.upper()]
            args = split_operands(rest)
            if len(args) != len(params):
                raise AsmError(f"line {line_no}: macro {head} takes {len(params)} arguments")
            self.macro_count += 1
            body_lines = []
            for body_line in body:
                for param, arg in sorted(zip(params, args), key=lambda item: -len(item[0])):
                    body_line = body_line.replace("\\" + param, arg)
                body_lines.append((line_no, body_line.replace("\\@", str(self.macro_count))))
            expanded.extend(self.substitute(body_lines, depth + 1))
        return expanded

    # first pass: labels, pseudo expansion and sizes
    def read(self, lines):
        pending = []
        for line_no, text in self.expand(lines):
            while True:
                match = re.match(r"^([A-Za-z_.][\w.]*):\s*", text)
                if not match:
                    break
                name = match.group(1)
                if name in self.symbols:
                    raise AsmError(f"line {line_no}: label '{name}' defined twice")
                self.symbols[name] = self.data_location if self.data_location is not None else self.location
                text = text[match.end():]
            if not text:
                continue
            if text.startswith("."):
                self.directive(line_no, text, pending)
                continue
            if self.data_location is not None:
                raise AsmError(f"line {line_no}: instruction inside a .data section")
            guard, negate = 7, False
            match = re.match(r"^@(!?)([pP][0-7T]|PT|pt)\s+", text)
            if match:
                negate = match.group(1) == "!"
                guard = pred_index(match.group(2))
                text = text[match.end():]
            head, _, rest = text.partition(" ")
            mnemonic = head.upper()
            operands = split_operands(rest)
            if mnemonic == "LI":
                # 32-bit constant: MOVHI then IADDI, or MOVI alone
                pending.append((line_no, text, operands, guard, negate, self.location))
                self.insts.append(Inst(line_no, text, "LI.HI", operands, guard, negate, self.location))
                self.location += 8
                self.insts.append(Inst(line_no, text, "LI.LO", operands, guard, negate, self.location))
                self.location += 8
                continue
            self.insts.append(Inst(line_no, text, mnemonic, operands, guard, negate, self.location))
            self.location += 8

    def directive(self, line_no, text, pending):
        name, _, rest = text.partition(" ")
        rest = rest.strip()
        if name == ".org":
            self.location = parse_int(rest, self.symbols)
            self.data_location = None
        elif name == ".data":
            self.data_location = parse_int(rest, self.symbols)
        elif name == ".text":
            self.data_location = None
        elif name == ".equ":
            key, value = [part.strip() for part in rest.split(",", 1)]
            self.symbols[key] = parse_int(value, self.symbols)
        elif name == ".word":
            if self.data_location is None:
                raise AsmError(f"line {line_no}: .word outside a .data section")
            for item in split_operands(rest):
                self.memory.append((self.data_location, item, line_no))
                self.data_location += 4
        elif name == ".dword":
            inst = Inst(line_no, text, ".DWORD", [rest], 7, False, self.location)
            self.insts.append(inst)
            self.location += 8
        elif name == ".launch":
            for item in rest.split():
                key = item.partition("=")[0]
                if key not in LAUNCH_KEYS:
                    raise AsmError(f"line {line_no}: unknown launch field '{key}'")
            self.directives.append((line_no, name[1:], rest))
        elif name in (".config", ".expect_trap", ".expect_mem", ".expect_exit", ".window", ".fetch_error",
                      ".poison", ".watchdog_meet"):
            self.directives.append((line_no, name[1:], rest))
        else:
            raise AsmError(f"line {line_no}: unknown directive {name}")

    # second pass: operands
    def resolve(self):
        for inst in self.insts:
            try:
                self.resolve_one(inst)
            except AsmError as err:
                raise AsmError(f"line {inst.line_no}: {err}") from err

    def resolve_one(self, inst):
        ops = inst.operands
        mnemonic = inst.mnemonic
        if mnemonic == ".DWORD":
            inst.raw = parse_int(ops[0], self.symbols) & (2**64 - 1)
            return
        if mnemonic in ("LI.HI", "LI.LO"):
            if len(ops) != 2:
                raise AsmError("LI takes a register and a value")
            value = parse_int(ops[1], self.symbols) & 0xFFFFFFFF
            low = value & 0xFFFF
            low_signed = low - 0x10000 if low & 0x8000 else low
            high = ((value - low_signed) >> 16) & 0xFFFF
            dst = reg_index(ops[0])
            if mnemonic == "LI.HI":
                inst.mnemonic = "MOVHI"
                inst.dst, inst.imm = dst, high
            else:
                inst.mnemonic = "IADDI"
                inst.dst, inst.srcs, inst.imm = dst, {"a": dst}, low
            return
        base, _, suffix = mnemonic.partition(".")
        if base not in OPCODES:
            raise AsmError(f"unknown mnemonic '{mnemonic}'")
        inst.mnemonic = base
        fmt = OPCODES[base][1]
        if base in ("ISETP", "ISETPI", "FSETP"):
            if suffix not in COMPARE_CODES:
                raise AsmError(f"{base} needs a compare code suffix")
            inst.func = COMPARE_CODES[suffix]
            if base == "FSETP" and inst.func > 5:
                raise AsmError("FSETP takes compare codes EQ to GE only")
        elif suffix:
            raise AsmError(f"unexpected suffix on '{mnemonic}'")

        def need(count):
            if len(ops) != count:
                raise AsmError(f"{base} takes {count} operands")

        if fmt == "none":
            need(0)
        elif fmt == "off":
            need(1)
            target = parse_int(ops[0], self.symbols)
            delta = target - inst.addr - 8
            if delta % 8:
                raise AsmError("branch target is not 8-byte aligned")
            inst.imm = check_imm16(delta // 8, inst)
            if not -0x8000 <= delta // 8 <= 0x7FFF:
                raise AsmError("branch target out of range")
        elif fmt == "b":
            need(1)
            inst.barrier = barrier_index(ops[0])
        elif fmt == "a":
            need(1)
            inst.srcs = {"a": reg_index(ops[0])}
        elif fmt == "r1":
            need(2)
            inst.dst = reg_index(ops[0])
            inst.srcs = {"a": reg_index(ops[1])}
        elif fmt == "r2":
            need(3)
            inst.dst = reg_index(ops[0])
            inst.srcs = {"a": reg_index(ops[1]), "b": reg_index(ops[2])}
        elif fmt == "r3":
            need(4)
            inst.dst = reg_index(ops[0])
            inst.srcs = {"a": reg_index(ops[1]), "b": reg_index(ops[2]), "c": reg_index(ops[3])}
        elif fmt == "sel":
            need(4)
            inst.dst = reg_index(ops[0])
            inst.srcs = {"a": reg_index(ops[1]), "b": reg_index(ops[2])}
            inst.pred_src = pred_index(ops[3])
        elif fmt == "p2":
            need(3)
            inst.pdst = pred_index(ops[0])
            inst.srcs = {"a": reg_index(ops[1]), "b": reg_index(ops[2])}
        elif fmt == "p1i":
            need(3)
            inst.pdst = pred_index(ops[0])
            inst.srcs = {"a": reg_index(ops[1])}
            inst.imm = check_imm16(parse_int(ops[2], self.symbols), inst)
        elif fmt == "di":
            need(2)
            inst.dst = reg_index(ops[0])
            inst.imm = check_imm16(parse_int(ops[1], self.symbols), inst)
        elif fmt == "s2r":
            need(2)
            inst.dst = reg_index(ops[0])
            key = ops[1].strip().upper()
            inst.selector = SPECIAL_REGS[key] if key in SPECIAL_REGS else parse_int(ops[1], self.symbols)
        elif fmt == "ri":
            need(3)
            inst.dst = reg_index(ops[0])
            inst.srcs = {"a": reg_index(ops[1])}
            inst.imm = check_imm16(parse_int(ops[2], self.symbols), inst)
        elif fmt == "ld":
            need(2)
            inst.dst = reg_index(ops[0])
            address, offset = parse_address(ops[1], self.symbols)
            inst.srcs = {"a": address}
            inst.imm = check_imm16(offset, inst)
        elif fmt == "st":
            need(2)
            address, offset = parse_address(ops[1], self.symbols)
            inst.srcs = {"d": reg_index(ops[0]), "a": address}
            inst.imm = check_imm16(offset, inst)
        if inst.pdst == 7:
            raise AsmError("predicate destination P7 is not writable")

    # next-use hints
    def index_of(self):
        return {inst.addr: index for index, inst in enumerate(self.insts)}

    def reads(self, inst):
        return set(inst.srcs.values()) if inst.raw is None else set()

    def kills(self, inst, reg):
        return inst.raw is None and inst.guard == 7 and not inst.negate and inst.dst == reg

    def next_use(self, start, reg, by_addr):
        """Distance from instruction start-1 to the next read of reg, 0 if dead, 7 if unknown."""
        index, distance, seen = start, 1, set()
        while distance <= HINT_MAX_DISTANCE:
            if index >= len(self.insts):
                return 0
            inst = self.insts[index]
            if inst.raw is not None:
                return HINT_FAR
            if reg in self.reads(inst):
                return distance
            if self.kills(inst, reg):
                return 0
            if inst.mnemonic == "BRA" and inst.guard == 7 and not inst.negate:
                offset = inst.imm - 0x10000 if inst.imm & 0x8000 else inst.imm
                target = inst.addr + 8 + offset * 8
                if target not in by_addr or target in seen:
                    return HINT_FAR
                seen.add(target)
                index = by_addr[target]
                distance += 1
                continue
            if inst.mnemonic in FLOW_BREAK:
                return HINT_FAR
            if index + 1 < len(self.insts) and self.insts[index + 1].addr != inst.addr + 8:
                return HINT_FAR
            index += 1
            distance += 1
        return HINT_FAR

    def hints(self, scramble=None):
        by_addr = self.index_of()
        for index, inst in enumerate(self.insts):
            inst.hint = {}
            if inst.raw is not None:
                continue
            for field, reg in inst.srcs.items():
                if self.kills(inst, reg) and field != "d":
                    inst.hint[field] = 0
                else:
                    inst.hint[field] = self.next_use(index + 1, reg, by_addr)
            if inst.dst is not None:
                inst.hint["d"] = self.next_use(index + 1, inst.dst, by_addr)
            # hints steer only the register-file cache, so any value in a used field is legal
            if scramble is not None:
                for field in inst.hint:
                    if scramble.random() < 0.3:
                        inst.hint[field] = scramble.randint(0, HINT_FAR)

    # encoding
    def encode(self, inst):
        if inst.raw is not None:
            return inst.raw
        opcode, fmt = OPCODES[inst.mnemonic]
        word = opcode | (inst.guard << 8) | (int(inst.negate) << 11)
        d_field = 0
        if inst.dst is not None:
            d_field = inst.dst
        elif inst.pdst is not None:
            d_field = inst.pdst | (inst.func << 3)
        elif "d" in inst.srcs:
            d_field = inst.srcs["d"]
        elif inst.barrier is not None:
            d_field = inst.barrier
        word |= d_field << 12
        if "a" in inst.srcs:
            word |= inst.srcs["a"] << 20
        if inst.selector is not None:
            word |= (inst.selector & 0xFF) << 20
        if "b" in inst.srcs:
            word |= inst.srcs["b"] << 28
        if "c" in inst.srcs:
            word |= inst.srcs["c"] << 36
        if inst.pred_src is not None:
            word |= inst.pred_src << 36
        if inst.imm is not None:
            word |= (inst.imm & 0xFFFF) << 28
        word |= inst.hint.get("d", 0) << 44
        word |= inst.hint.get("a", 0) << 47
        word |= inst.hint.get("b", 0) << 50
        word |= inst.hint.get("c", 0) << 53
        return word

    def write(self, out, scramble=None):
        self.resolve()
        self.hints(scramble)
        addresses = set()
        for inst in self.insts:
            if inst.addr in addresses:
                raise AsmError(f"line {inst.line_no}: address 0x{inst.addr:x} used twice")
            addresses.add(inst.addr)
            out.write(f"code {inst.addr:08x} {self.encode(inst):016x}\n")
        for addr, item, line_no in self.memory:
            try:
                value = parse_int(item, self.symbols) & 0xFFFFFFFF
            except AsmError as err:
                raise AsmError(f"line {line_no}: {err}") from err
            out.write(f"mem {addr:08x} {value:08x}\n")
        for line_no, kind, rest in self.directives:
            fields = []
            for item in rest.split():
                key, sep, value = item.partition("=")
                if not sep:
                    raise AsmError(f"line {line_no}: expected key=value, got '{item}'")
                try:
                    number = parse_int(value, self.symbols)
                except AsmError as err:
                    raise AsmError(f"line {line_no}: {err}") from err
                fields.append(f"{key}={number & 0xFFFFFFFF:x}")
            out.write(f"{kind} {' '.join(fields)}\n")
        for name, value in sorted(self.symbols.items()):
            out.write(f"symbol {name} {value & 0xFFFFFFFF:x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("source")
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("-D", "--define", action="append", default=[], help="NAME=VALUE symbol")
    parser.add_argument("--scramble-hints", type=int, metavar="SEED",
                        help="replace some next-use hints with random values drawn from SEED")
    args = parser.parse_args()
    asm = Assembler()
    for item in args.define:
        key, _, value = item.partition("=")
        asm.symbols[key] = int(value, 0)
    try:
        with open(args.source, encoding="utf-8") as source:
            asm.read(source.readlines())
        with open(args.output, "w", encoding="utf-8") as out:
            asm.write(out, None if args.scramble_hints is None else random.Random(args.scramble_hints))
    except AsmError as err:
        sys.exit(f"{args.source}: {err}")


if __name__ == "__main__":
    main()
