#!/usr/bin/env python3
"""Writes a random program for the top-level harness from a seed."""

import argparse
import random
import sys

WINDOW_BASE = 0x10000000
WINDOW_BYTES = 0x10000
SHARED_BASE = 0x30000000
SHARED_BYTES = 0x1000
SHARED_BUFFER = 0x800
SLOT_BYTES = 128
WARPS = 48
WARPS_PER_PARTITION = 24
BARRIERS = 16
PARTITION_ROWS = 1024
MAX_CTA_WARPS = 6

# offsets in a warp's window
OWN_SLOT = 0x0
NEIGHBOUR_SLOTS = 0x10
NEIGHBOURS = 4
JUMP_TABLES = 0x100
JUMP_ENTRIES = 32
MAX_SWITCHES = 16
DEADLOCK_FLAG = 0x0c
PRIVATE = 0x2000
PRIVATE_SLOTS = 32
PRIVATE_FILLED = 8

# reserved registers
WINDOW = 0
LANE_BASE = 1
SHARED_SLOT = 2
LANE4 = 3
ADDRESS = 4
COUNTERS = (5, 6)
TARGET = 7
FIRST_DATA = 8
CONVERGENCE_BARRIERS = 16
QUANTUMS = [1, 1, 2, 3, 5, 8, 16, 64, 64, 255]

ALU_R2 = ["IADD", "ISUB", "AND", "OR", "XOR", "SHL", "SHR", "SRA", "IMIN", "IMAX"]
ALU_R1 = ["MOV", "IABS"]
ALU_RI = ["IADDI", "ANDI", "ORI", "XORI", "SHLI", "SHRI", "SRAI", "IMINI", "IMAXI"]
FMA_R2 = ["IMUL", "IMULHI", "FADD", "FMUL"]
FMA_R3 = ["IMAD", "FFMA"]
FMA_R1 = ["F2I", "I2F"]
SFU = ["RCP", "SQRT", "SIN", "COS", "EX2", "LG2"]
MEDIA = ["VADD8", "VSUB8", "VADD16", "VSUB16", "VADDS16", "VSUBS16", "VABSD8", "VMIN8", "VMAX8", "VAVG8",
         "VMUL16"]
INT_CODES = ["EQ", "NE", "LT", "LE", "GT", "GE", "LTU", "GEU"]
FLOAT_CODES = ["EQ", "NE", "LT", "LE", "GT", "GE"]

PROFILES = {
    "register": {
        "alu": 30, "fma": 20, "sfu": 6, "media": 8, "setp": 6, "sel": 4, "guarded": 10, "private": 4,
        "shared": 2, "gather": 2, "if": 3, "loop": 2, "switch": 1, "exit": 0.5, "deep": 0.3, "barrier": 1,
        "yield": 0.5,
    },
    "control": {
        "alu": 14, "fma": 5, "sfu": 3, "media": 3, "setp": 5, "sel": 2, "guarded": 8, "private": 4,
        "shared": 2, "gather": 2, "if": 12, "loop": 6, "switch": 5, "exit": 2, "deep": 3, "barrier": 2,
        "yield": 3,
    },
    "memory": {
        "alu": 12, "fma": 5, "sfu": 2, "media": 3, "setp": 4, "sel": 2, "guarded": 5, "private": 18,
        "shared": 14, "gather": 8, "if": 4, "loop": 3, "switch": 1, "exit": 1, "deep": 0.5, "barrier": 6,
        "yield": 1,
    },
}
NESTED = {"if", "loop", "switch", "deep"}


class Generator:
    def __init__(self, seed, poison=False, deadlock=False):
        self.random = random.Random(seed)
        self.seed = seed
        self.poison = poison
        self.deadlock = deadlock
        self.prologue_loads = 1
        self.profile = list(PROFILES)[seed % len(PROFILES)]
        self.weights = {kind: weight * self.random.uniform(0.5, 1.5)
                        for kind, weight in PROFILES[self.profile].items()}
        data_range = {"register": (3, 5), "control": (6, 12), "memory": (6, 16)}[self.profile]
        self.data = [FIRST_DATA + index for index in range(self.random.randint(*data_range))]
        self.max_depth = {"register": 4, "control": 10, "memory": 5}[self.profile]
        self.budget = self.random.randint(50, 110)
        # handshake stalls of the harness, from none to heavy backpressure
        self.stall = self.random.choice([0, 10, 20, 20, 40])
        self.quantum = self.random.choice(QUANTUMS)
        self.lines = []
        self.labels = 0
        self.phase = 0
        self.switches = []
        # convergence barriers that a lane may still wait at or be counted in, the constructs that
        # enclose the next instruction, and whether each of them was set by the whole group
        self.busy = set()
        self.frames = []
        self.whole = True

    # helpers
    def emit(self, text):
        self.lines.append("    " + text)
        self.budget -= 1

    def label(self, name):
        self.lines.append(f"{name}:")

    def new_label(self, stem):
        self.labels += 1
        return f"{stem}_{self.labels}"

    def reg(self):
        return f"r{self.random.choice(self.data)}"

    def source(self):
        if self.random.random() < 0.08:
            return f"r{LANE4}"
        return self.reg()

    def pred(self):
        return f"p{self.random.randint(0, 6)}"

    def guard(self, chance):
        if self.random.random() >= chance:
            return ""
        return f"@{'!' if self.random.random() < 0.4 else ''}{self.pred()} "

    def imm(self):
        return self.random.choice([self.random.randint(-8, 8), self.random.randint(-0x8000, 0x7FFF),
                                   self.random.randint(0, 31)])

    # straight-line instructions
    def alu(self, guard=""):
        kind = self.random.random()
        if kind < 0.45:
            self.emit(f"{guard}{self.random.choice(ALU_R2)} {self.reg()}, {self.source()}, {self.source()}")
        elif kind < 0.8:
            self.emit(f"{guard}{self.random.choice(ALU_RI)} {self.reg()}, {self.source()}, {self.imm()}")
        elif kind < 0.88:
            self.emit(f"{guard}{self.random.choice(ALU_R1)} {self.reg()}, {self.source()}")
        elif kind < 0.95:
            self.emit(f"{guard}{self.random.choice(['MOVI', 'MOVHI'])} {self.reg()}, {self.random.randint(-0x8000, 0x7FFF)}")
        else:
            self.emit(f"{guard}S2R {self.reg()}, {self.random.choice(['laneid', 'warpid'])}")

    def fma(self, guard=""):
        kind = self.random.random()
        if kind < 0.5:
            self.emit(f"{guard}{self.random.choice(FMA_R2)} {self.reg()}, {self.source()}, {self.source()}")
        elif kind < 0.75:
            self.emit(f"{guard}{self.random.choice(FMA_R3)} {self.reg()}, {self.source()}, {self.source()}, {self.source()}")
        elif kind < 0.9:
            self.emit(f"{guard}{self.random.choice(FMA_R1)} {self.reg()}, {self.source()}")
        else:
            self.emit(f"{guard}IMULI {self.reg()}, {self.source()}, {self.imm()}")

    def sfu(self, guard=""):
        self.emit(f"{guard}{self.random.choice(SFU)} {self.reg()}, {self.source()}")

    def media(self, guard=""):
        self.emit(f"{guard}{self.random.choice(MEDIA)} {self.reg()}, {self.source()}, {self.source()}")

    def setp(self, guard=""):
        kind = self.random.random()
        if kind < 0.4:
            self.emit(f"{guard}ISETP.{self.random.choice(INT_CODES)} {self.pred()}, {self.source()}, {self.source()}")
        elif kind < 0.8:
            self.emit(f"{guard}ISETPI.{self.random.choice(INT_CODES)} {self.pred()}, {self.source()}, {self.imm()}")
        else:
            self.emit(f"{guard}FSETP.{self.random.choice(FLOAT_CODES)} {self.pred()}, {self.source()}, {self.source()}")

    def sel(self, guard=""):
        self.emit(f"{guard}SEL {self.reg()}, {self.source()}, {self.source()}, {self.random.choice([self.pred(), 'pt'])}")

    def guarded(self):
        getattr(self, self.random.choice(["alu", "alu", "fma", "media", "sfu", "sel", "setp"]))(self.guard(1.0))

    # memory: lanes own their private words, and a CTA's warps swap slots through two buffers, writing
    # one and reading the other between barriers
    def private(self):
        slot = SLOT_BYTES * self.random.randrange(PRIVATE_SLOTS)
        guard = self.guard(0.3)
        if self.random.random() < 0.5:
            self.emit(f"{guard}ST {self.reg()}, [r{LANE_BASE} + {slot}]")
        else:
            self.emit(f"{guard}LD {self.reg()}, [r{LANE_BASE} + {slot}]")

    def shared(self):
        write_buffer = SHARED_BUFFER * (self.phase % 2)
        read_buffer = SHARED_BUFFER * ((self.phase + 1) % 2)
        kind = self.random.random()
        guard = self.guard(0.3)
        if kind < 0.4:
            self.emit(f"{guard}ST {self.reg()}, [r{SHARED_SLOT} + {write_buffer}]")
        elif kind < 0.55:
            self.emit(f"{guard}LD {self.reg()}, [r{SHARED_SLOT} + {self.random.choice([write_buffer, read_buffer])}]")
        else:
            neighbour = self.random.randrange(NEIGHBOURS)
            self.emit(f"LD r{ADDRESS}, [r{WINDOW} + {NEIGHBOUR_SLOTS + 4 * neighbour}]")
            if self.random.random() < 0.5:
                self.emit(f"IADD r{ADDRESS}, r{ADDRESS}, r{LANE4}")
            else:
                self.emit(f"ANDI r{TARGET}, {self.reg()}, 0x7c")
                self.emit(f"IADD r{ADDRESS}, r{ADDRESS}, r{TARGET}")
            self.emit(f"{guard}LD {self.reg()}, [r{ADDRESS} + {read_buffer}]")

    def gather(self):
        self.emit(f"ANDI r{ADDRESS}, {self.reg()}, 0xffc")
        self.emit(f"IADD r{ADDRESS}, r{ADDRESS}, r{WINDOW}")
        self.emit(f"{self.guard(0.2)}LD {self.reg()}, [r{ADDRESS} + {PRIVATE}]")

    # control flow
    def condition(self, lane_bit=None):
        predicate = self.pred()
        kind = 0.0 if lane_bit is not None else self.random.random()
        if kind < 0.35:
            bit = self.random.randint(0, 4) if lane_bit is None else lane_bit
            self.emit(f"ANDI r{ADDRESS}, r{LANE4}, {4 << bit}")
            self.emit(f"ISETPI.{self.random.choice(['EQ', 'NE'])} {predicate}, r{ADDRESS}, 0")
        elif kind < 0.65:
            self.emit(f"ISETPI.{self.random.choice(INT_CODES)} {predicate}, {self.reg()}, {self.imm()}")
        elif kind < 0.85:
            self.emit(f"ISETP.{self.random.choice(INT_CODES)} {predicate}, {self.reg()}, {self.reg()}")
        else:
            # the same for every lane of a warp
            self.emit(f"SHRI r{ADDRESS}, r{WINDOW}, 16")
            self.emit(f"ANDI r{ADDRESS}, r{ADDRESS}, {1 << self.random.randint(0, 2)}")
            self.emit(f"ISETPI.NE {predicate}, r{ADDRESS}, 0")
        return ("@!" if self.random.random() < 0.3 else "@") + predicate

    def body(self, depth, loops, size):
        stop = self.budget - size
        while self.budget > stop and self.budget > 0:
            self.item(depth, loops)

    # A construct takes a barrier that no enclosing construct holds and that no earlier path of an
    # enclosing construct has used, because lanes of an earlier path can still wait at its inner
    # barriers while a later path runs. At a construct's join every barrier taken inside it is free
    # again, unless its BSSY left lanes out. Those lanes pass the join early and can run what follows
    # while the other paths are still inside, so its barriers stay taken until the enclosing join. Such
    # a BSSY is never placed in a loop, where the early lanes would run it again while the others wait.
    def open(self, guarded=False):
        barrier = self.random.choice([index for index in range(CONVERGENCE_BARRIERS) if index not in self.busy])
        for frame in self.frames:
            frame["used"].add(barrier)
        guard = self.guard(1.0) if guarded and self.whole else ""
        self.frames.append({"barrier": barrier, "busy": set(self.busy), "used": {barrier}, "whole": self.whole,
                            "guarded": bool(guard)})
        self.busy.add(barrier)
        self.whole = self.whole and not guard
        self.emit(f"{guard}BSSY B{barrier}")

    def next_path(self):
        self.busy |= self.frames[-1]["used"]

    def close(self):
        frame = self.frames.pop()
        self.emit(f"BSYNC B{frame['barrier']}")
        self.whole = frame["whole"]
        if not frame["guarded"]:
            self.busy = frame["busy"]

    def nesting_room(self):
        return CONVERGENCE_BARRIERS - len(self.busy)

    def if_else(self, depth, loops):
        join, other = self.new_label("join"), self.new_label("else")
        guard = self.condition()
        self.open(guarded=depth > 0 and not loops and self.random.random() < 0.3)
        self.emit(f"{guard} BRA {other}")
        self.body(depth + 1, loops, self.random.randint(1, 8))
        self.exit_path(depth)
        self.emit(f"BRA {join}")
        self.label(other)
        self.next_path()
        if self.random.random() < 0.75:
            self.body(depth + 1, loops, self.random.randint(1, 8))
            self.exit_path(depth)
        self.label(join)
        self.close()

    def exit_path(self, depth):
        # a whole path leaves now and then
        if depth > 0 and self.random.random() < 0.03 * self.weights["exit"]:
            self.emit("EXIT")

    def deep(self, depth, loops, levels=None):
        # each level sends some lanes straight to its join and the others one level deeper
        forced = levels is not None
        levels = min(levels or self.random.randint(4, 9), self.nesting_room() - 1)
        joins = []
        # each lane bit splits a forced nest once, and each such split diverges in a full warp
        bits = self.random.sample(range(5), 5) if forced else []
        # a load of the warp is often in flight while the levels diverge
        if self.random.random() < 0.6:
            self.emit(f"LD {self.reg()}, [r{LANE_BASE} + {SLOT_BYTES * self.random.randrange(PRIVATE_SLOTS)}]")
        for _ in range(levels):
            join = self.new_label("deep")
            joins.append(join)
            self.open()
            if (bits and self.random.random() < 0.5) or (not forced and self.random.random() < 0.7):
                guard = self.condition(lane_bit=bits.pop() if forced else None)
                deeper = self.new_label("deeper")
                self.emit(f"{guard} BRA {deeper}")
                self.alu()
                if self.random.random() < 0.15:
                    self.emit(f"{self.guard(0.8)}EXIT")
                self.emit(f"BRA {join}")
                self.label(deeper)
        self.body(depth + levels, loops, self.random.randint(2, 6))
        self.exit_path(depth + levels)
        for join in reversed(joins):
            self.label(join)
            self.close()
            if self.random.random() < 0.3:
                self.alu()

    def loop(self, depth, loops):
        counter = f"r{COUNTERS[loops]}"
        top, done = self.new_label("loop"), self.new_label("done")
        if self.random.random() < 0.6:
            self.emit(f"ANDI {counter}, {self.reg()}, {self.random.choice([1, 3])}")
            self.emit(f"IADDI {counter}, {counter}, 1")
        else:
            self.emit(f"MOVI {counter}, {self.random.randint(1, 4)}")
        self.open()
        self.label(top)
        self.body(depth + 1, loops + 1, self.random.randint(2, 10))
        # some lanes leave from the middle of the body, outside any inner construct, where no inner
        # barrier counts them
        if self.random.random() < 0.3:
            self.emit(f"{self.condition()} BRA {done}")
            self.body(depth + 1, loops + 1, self.random.randint(1, 3))
        if self.random.random() < 0.2:
            self.emit("YIELD")
        predicate = self.pred()
        self.emit(f"IADDI {counter}, {counter}, -1")
        self.emit(f"ISETPI.GT {predicate}, {counter}, 0")
        self.emit(f"@{predicate} BRA {top}")
        self.label(done)
        self.close()

    def switch(self, depth, loops):
        index = len(self.switches)
        # from two targets to one for each lane
        many = self.random.random() < 0.35
        count = self.random.choice([self.random.randint(8, JUMP_ENTRIES), JUMP_ENTRIES]) if many else \
            self.random.randint(2, 4)
        cases = [self.new_label("case") for _ in range(count)]
        table = cases + [self.random.choice(cases) for _ in range(JUMP_ENTRIES - count)]
        self.random.shuffle(table)
        self.switches.append(table)
        join = self.new_label("join")
        if many and self.random.random() < 0.6:
            self.emit(f"IADD r{TARGET}, r{LANE4}, r{WINDOW}")
        else:
            self.emit(f"ANDI r{TARGET}, {self.reg()}, {4 * JUMP_ENTRIES - 4}")
            self.emit(f"IADD r{TARGET}, r{TARGET}, r{WINDOW}")
        self.emit(f"LD r{TARGET}, [r{TARGET} + {JUMP_TABLES + 4 * JUMP_ENTRIES * index}]")
        guard = self.condition() + " " if self.random.random() < 0.4 else ""
        self.open(guarded=depth > 0 and not loops and self.random.random() < 0.3)
        self.emit(f"{guard}BRX r{TARGET}")
        if guard:
            self.body(depth + 1, loops, self.random.randint(1, 4))
        self.emit(f"BRA {join}")
        for case in cases:
            self.label(case)
            self.next_path()
            self.body(depth + 1, loops, self.random.randint(0 if many else 1, 5))
            self.exit_path(depth + 1)
            self.emit(f"BRA {join}")
        self.label(join)
        self.close()

    def item(self, depth, loops):
        kinds = dict(self.weights)
        if depth >= self.max_depth or self.nesting_room() < 2:
            for kind in NESTED:
                kinds[kind] = 0
        if loops >= len(COUNTERS):
            kinds["loop"] = 0
        if len(self.switches) >= MAX_SWITCHES:
            kinds["switch"] = 0
        # barriers only outside any branch, where every live lane of every warp arrives
        if depth > 0:
            kinds["barrier"] = 0
        if depth == 0:
            kinds["exit"] = 0
        kind = self.random.choices(list(kinds), weights=list(kinds.values()))[0]
        if kind == "if":
            self.if_else(depth, loops)
        elif kind == "loop":
            self.loop(depth, loops)
        elif kind == "switch":
            self.switch(depth, loops)
        elif kind == "deep":
            self.deep(depth, loops)
        elif kind == "exit":
            self.emit(f"{self.guard(0.9)}EXIT")
        elif kind == "barrier":
            self.emit("BAR")
            self.phase += 1
        elif kind == "yield":
            self.emit("YIELD")
        else:
            getattr(self, kind)()

    # program, data and launches
    def prologue(self):
        self.emit(f"S2R r{LANE4}, laneid")
        self.emit(f"SHLI r{LANE4}, r{LANE4}, 2")
        self.emit(f"S2R r{ADDRESS}, warpid")
        self.emit(f"SHLI r{ADDRESS}, r{ADDRESS}, 16")
        self.emit(f"LI r{WINDOW}, {WINDOW_BASE:#x}")
        self.emit(f"IADD r{WINDOW}, r{WINDOW}, r{ADDRESS}")
        self.emit(f"IADD r{LANE_BASE}, r{WINDOW}, r{LANE4}")
        self.emit(f"IADDI r{LANE_BASE}, r{LANE_BASE}, {PRIVATE}")
        self.emit(f"LD r{SHARED_SLOT}, [r{WINDOW} + {OWN_SLOT}]")
        self.emit(f"IADD r{SHARED_SLOT}, r{SHARED_SLOT}, r{LANE4}")
        for counter in COUNTERS:
            self.emit(f"MOVI r{counter}, 0")
        self.emit(f"MOVI r{TARGET}, 0")
        # every data register is written in every lane before any read
        for register in self.data:
            kind = self.random.random()
            if kind < 0.35:
                self.emit(f"LD r{register}, [r{LANE_BASE} + {SLOT_BYTES * self.random.randrange(PRIVATE_FILLED)}]")
                self.prologue_loads += 1
            elif kind < 0.65:
                self.emit(f"IADDI r{register}, r{LANE4}, {self.imm()}")
            else:
                self.emit(f"LI r{register}, {self.random.getrandbits(32):#x}")

    def deadlock_check(self):
        # a warp whose flag word is set deadlocks here, before any lane can have exited: its low lanes
        # wait at B1 and then its high lanes at B0, and each barrier holds the other's lanes. These
        # lines do not count against the budget, and in the other warps they leave r7 and p6 as the
        # prologue does, so that the rest of the program runs as without them.
        self.lines += [f"    LD r{TARGET}, [r{WINDOW} + {DEADLOCK_FLAG}]", f"    ISETPI.NE p6, r{TARGET}, 0",
                       "    @!p6 BRA deadlock_skip", f"    ISETPI.LT p5, r{LANE4}, 64", "    BSSY B0",
                       "    BSSY B1", "    @p5 BRA deadlock_low", "deadlock_wait:", "    BSYNC B0", "    EXIT",
                       "deadlock_low:", "    BSYNC B1", "    EXIT", "deadlock_skip:"]

    def program(self):
        self.label("start")
        self.prologue()
        if self.deadlock:
            self.deadlock_check()
        if self.profile == "control" or self.random.random() < 0.3:
            self.deep(0, 0, self.random.randint(9, 12))
        while self.budget > 0:
            self.item(0, 0)
        if self.phase == 0 or self.random.random() < 0.5:
            self.emit("BAR")
            self.phase += 1
        # final registers to memory
        for index, register in enumerate(self.data):
            self.emit(f"ST r{register}, [r{LANE_BASE} + {SLOT_BYTES * (PRIVATE_SLOTS - 1 - index % 8)}]")
        self.emit("EXIT")

    def launches(self):
        count = self.random.randint(16, WARPS)
        warps = self.random.sample(range(WARPS), count)
        low = -(-count // MAX_CTA_WARPS)
        ctas = self.random.randint(low, min(BARRIERS, count))
        sizes = [1] * ctas
        for _ in range(count - ctas):
            sizes[self.random.choice([index for index, size in enumerate(sizes) if size < MAX_CTA_WARPS])] += 1
        per_partition = [sum(1 for warp in warps if warp // WARPS_PER_PARTITION == side) for side in (0, 1)]
        registers = max(self.data) + 1
        room = min(PARTITION_ROWS // max(1, most) for most in per_partition)
        spare = max(0, min(room, 256) - registers)
        self.reg_count = registers + self.random.randint(0, spare)
        groups, start = [], 0
        for size in sizes:
            groups.append(warps[start:start + size])
            start += size
        order = []
        for cta, members in enumerate(groups):
            for member, warp in enumerate(members):
                order.append({"warp": warp, "cta": cta, "id": 0x200 + cta, "member": member, "size": len(members)})
        self.random.shuffle(order)
        rows = [0, 0]
        for launch in order:
            side = launch["warp"] // WARPS_PER_PARTITION
            launch["reg_base"] = rows[side]
            rows[side] += self.reg_count

        # a one-warp CTA is launched again into its own slot, with its own barrier id, once the slot is free
        single = [launch for launch in order if launch["size"] == 1]
        again = self.random.sample(single, min(len(single), self.random.randint(0, 4)))
        for round_index in range(self.random.randint(1, 2) if again else 0):
            for launch in again:
                order.append(dict(launch, id=0x300 + 0x10 * round_index + launch["cta"]))
        for launch in order:
            launch["mask"] = 0xFFFFFFFF
            if self.random.random() < 0.2:
                launch["mask"] = self.random.getrandbits(32) or 1
        return order

    def deadlock_warps(self, order, aims):
        # a separate stream, as for the poison aims. Only a warp launched once, with live lanes on both
        # sides of lane 16, and not named by a poison aim, deadlocks for certain.
        if not self.deadlock:
            return set()
        choice = random.Random(self.seed * 7919 + 2)
        launches = {}
        for launch in order:
            launches.setdefault(launch["warp"], []).append(launch)
        fit = sorted(warp for warp, runs in launches.items()
                     if len(runs) == 1 and runs[0]["mask"] & 0xFFFF and runs[0]["mask"] >> 16 and warp not in aims)
        return set(choice.sample(fit, min(len(fit), choice.randint(1, 3))))

    def poison_aims(self, order):
        # a separate stream, so that the program of a seed is the same with or without aims. The first aim
        # lies in the prologue, which every warp runs, and the others may lie past the end of a warp.
        if not self.poison:
            return {}
        choice = random.Random(self.seed * 7919 + 1)
        warps = sorted({launch["warp"] for launch in order})
        aims = {}
        for index, warp in enumerate(choice.sample(warps, choice.randint(1, 4))):
            limit = self.prologue_loads if index == 0 else self.prologue_loads + 3 * len(self.data)
            aims[warp] = (choice.randrange(limit), choice.randint(0, 1))
        return aims

    def write(self, out):
        self.program()
        order = self.launches()
        aims = self.poison_aims(order)
        deadlocked = self.deadlock_warps(order, aims)
        out.write(f"# random program, seed {self.seed}, {self.profile} profile, {len(self.data)} data registers\n")
        out.write(f".config stall={self.stall} yield_quantum={self.quantum}\n")
        for warp, (access, half) in sorted(aims.items()):
            out.write(f".poison warp={warp} access={access} half={half}\n")
        out.write(".org 0x100\n")
        out.write("\n".join(self.lines) + "\n")
        placed = set()
        for launch in order:
            warp = launch["warp"]
            if warp in placed:
                continue
            placed.add(warp)
            window = WINDOW_BASE + warp * WINDOW_BYTES
            shared = SHARED_BASE + launch["cta"] * SHARED_BYTES
            out.write(f".data {window + OWN_SLOT:#x}\n    .word {shared + SLOT_BYTES * launch['member']:#x}\n")
            if self.deadlock:
                out.write(f".data {window + DEADLOCK_FLAG:#x}\n    .word {int(warp in deadlocked)}\n")
            neighbours = [shared + SLOT_BYTES * ((launch["member"] + 1 + index) % launch["size"])
                          for index in range(NEIGHBOURS)]
            out.write(f".data {window + NEIGHBOUR_SLOTS:#x}\n    .word {', '.join(f'{value:#x}' for value in neighbours)}\n")
            if self.switches:
                out.write(f".data {window + JUMP_TABLES:#x}\n")
                for table in self.switches:
                    out.write(f"    .word {', '.join(table)}\n")
            out.write(f".data {window + PRIVATE:#x}\n")
            for _ in range(PRIVATE_FILLED):
                out.write("    .word " + ", ".join(f"{self.random.getrandbits(32):#x}" for _ in range(32)) + "\n")
        out.write(".text\n")
        placed = set()
        for launch in order:
            warp = launch["warp"]
            out.write(f".launch warp={warp} entry=start regs={self.reg_count} reg_base={launch['reg_base']} "
                      f"cta={launch['id']:#x} barrier={launch['cta']} cta_warps={launch['size']} mask={launch['mask']:#x}\n")
            if warp in placed:
                continue
            placed.add(warp)
            window = WINDOW_BASE + warp * WINDOW_BYTES
            out.write(f".window warp={warp} base={window:#x} limit={window + WINDOW_BYTES:#x}\n")
            shared = SHARED_BASE + launch["cta"] * SHARED_BYTES
            out.write(f".window warp={warp} base={shared:#x} limit={shared + SHARED_BYTES:#x}\n")
            if warp in deadlocked:
                out.write(f".expect_trap warp={warp} cause=14 pc=deadlock_wait\n")
            elif warp not in aims:
                out.write(f".expect_exit warp={warp}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("--poison", action="store_true",
                        help="answer a few loads and stores of some warps with poison")
    parser.add_argument("--deadlock", action="store_true",
                        help="make one to three warps trap with a convergence deadlock after the prologue")
    args = parser.parse_args()
    generator = Generator(args.seed, args.poison, args.deadlock)
    with open(args.output, "w", encoding="utf-8") as out:
        generator.write(out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
