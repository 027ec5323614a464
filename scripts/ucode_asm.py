#!/usr/bin/env python3
"""Assemble the engine microcode into rtl/pkg/msl_ucode_pkg.sv.

A program source is a Python file that defines PROGRAM (opcode and size names),
LENGTH (cycles from start to done), FIRST_SLOT (first free register slot) and
build(asm), which emits the program through the Asm methods below. A source may
instead list several programs that share its code in PROGRAMS, each with its
entry label.
"""

import argparse
import importlib.util
import os
import sys

# ISA
# A unit instruction carries the command fields of its unit and issues when the
# scoreboard allows. Control instructions run in the issue stage:
#   END       wait until nothing is in flight, then end the program
#   SYNC      wait until nothing is in flight
#   SETC      counter := imm
#   LOOP      counter -= 1, jump to target unless it reached zero
#   JMP, CALL, RET with a four-deep return stack
#   FAULT_IF  wait for the compare in flight, set the fault status if flag == imm[0]
#   ZERO_IF   the same for the zero-result status
#   INVALID_IF, REJECT_IF  the same for the invalid-input and invalid-signature status
#   JMP_IF    wait for the compare in flight, jump to target if flag == imm[0]; only
#             for flags of public values
# With index set, a unit instruction's imm is imm + counter (10 bits, wrapping).
# The scalar unit's word operations NINV and LOWMUL read one or two words (k, r)
# and write one word at m, which is also their dst for the scoreboard.
# With guard set, an add/subtract command reads src_b in place of src_a once the
# status is no longer OK, which writes zeros where results would go.
PC_BITS = 13
SPAN_BITS = 7
SLOT_WORDS = 8
CTX_WORDS = 1024

KINDS = {"CTL": 0, "MUL": 1, "AS": 2, "SC": 3}
CTL_OPS = {"NOP": 0, "END": 1, "JMP": 2, "CALL": 3, "RET": 4, "SETC": 5, "LOOP": 6,
           "SYNC": 7, "FAULT_IF": 8, "ZERO_IF": 9, "INVALID_IF": 10, "REJECT_IF": 11,
           "JMP_IF": 12}
MUL_OPS = {"AB": 0, "ABPC": 1, "ABMC": 2, "LDMOD": 3, "CLEAR": 4}
AS_OPS = {"ADD": 0, "SUB": 1, "DBL": 2, "COPY": 3, "LDZ": 4, "LDC": 5, "SEL": 6,
          "SCAN": 7, "CANON": 8, "CMP": 9, "CLEAR": 10}
SC_OPS = {"BLIND": 0, "DIGIT": 1, "NIBBLE": 2, "BIT": 3, "CLEAR": 4, "PAIR": 5, "NINV": 6,
          "LOWMUL": 7}
SC_WORD_OPS = ("NINV", "LOWMUL")
OPS = {"CTL": CTL_OPS, "MUL": MUL_OPS, "AS": AS_OPS, "SC": SC_OPS}

OPCODES = {"ECDSA_SIGN": 0x01, "ECDSA_VERIFY": 0x02, "EC_KEYGEN": 0x03, "ECDH": 0x04,
           "X25519": 0x05, "RSA_CRT_SIGN": 0x06, "RSA_PUBLIC": 0x07, "KEY_LOAD": 0x08}
SIZES = {"P256": 0, "P384": 1, "P521": 2, "X25519": 3, "RSA2048": 4, "RSA3072": 5,
         "RSA4096": 6}

# Field layout of one instruction, most significant first
FIELDS = [
    ("kind", 2), ("op", 4), ("dst", 10), ("src_a", 10), ("src_b", 10), ("src_c", 10),
    ("mod_sel", 1), ("words", 7), ("imm", 10), ("counter", 2), ("index", 1),
    ("guard", 1), ("target", PC_BITS), ("span_a", SPAN_BITS), ("span_b", SPAN_BITS),
    ("span_c", SPAN_BITS), ("span_dst", SPAN_BITS),
]
WIDTH = sum(width for _, width in FIELDS)


class Instr:
    def __init__(self, kind, op, **fields):
        self.kind = kind
        self.op = op
        self.f = {name: 0 for name, _ in FIELDS}
        self.f.update(fields)
        self.f["kind"] = KINDS[kind]
        self.f["op"] = OPS[kind][op]
        self.label = None  # jump target name, resolved at the end
        self.reads = []  # (first word, words) of every source, for scheduling
        self.writes = []

    def encode(self):
        value = 0
        for name, width in FIELDS:
            field = self.f[name]
            assert 0 <= field < (1 << width), (self.kind, self.op, name, field)
            value = (value << width) | field
        return value

    def text(self):
        f = self.f
        if self.kind == "CTL":
            args = []
            if self.op in ("JMP", "CALL", "LOOP", "JMP_IF"):
                args.append(f"@{f['target']}")
            if self.op in ("SETC", "LOOP"):
                args.append(f"c{f['counter']}")
            if self.op in ("SETC", "FAULT_IF", "ZERO_IF", "INVALID_IF", "REJECT_IF", "JMP_IF"):
                args.append(str(f["imm"]))
            return f"{self.op} " + " ".join(args)
        text = f"{self.kind}.{self.op} d={f['dst']} a={f['src_a']} b={f['src_b']}"
        if self.kind in ("MUL", "SC"):
            text += f" c={f['src_c']}"
        text += f" m={f['mod_sel']} w={f['words']} i={f['imm']}"
        if f["index"]:
            text += f"+c{f['counter']}"
        if f["guard"]:
            text += " guard"
        return text


# Pseudo addresses past the context, so the scheduler keeps digits in order
DIGIT_PORT = CTX_WORDS
SCALAR_REG = CTX_WORDS + 1


def span(addr, nwords):
    """Slots touched by nwords words from addr."""
    if nwords == 0:
        return 0
    assert addr + nwords <= CTX_WORDS, (addr, nwords)
    return (addr + nwords - 1) // SLOT_WORDS - addr // SLOT_WORDS + 1


class Asm:
    """Program builder: register names, instructions and labels."""

    def __init__(self, first_free_slot):
        self.code = []
        self.labels = {}
        self.regs = {}
        self.next_slot = first_free_slot

    # REGISTERS
    def reg(self, name, slots=1):
        if name not in self.regs:
            addr = self.next_slot * SLOT_WORDS
            self.next_slot += slots
            assert self.next_slot * SLOT_WORDS <= CTX_WORDS, "context full"
            self.regs[name] = addr
        return self.regs[name]

    def at(self, name, addr):
        self.regs[name] = addr
        return addr

    def addr(self, ref):
        return ref if isinstance(ref, int) else self.regs[ref]

    # CONTROL
    def label(self, name):
        assert name not in self.labels, name
        self.labels[name] = len(self.code)

    def here(self):
        return len(self.code)

    def ctl(self, op, target=None, counter=0, imm=0):
        ins = Instr("CTL", op, counter=counter, imm=imm)
        ins.label = target
        self.code.append(ins)
        return ins

    # UNIT COMMANDS
    def mul(self, op, dst=0, a=0, b=0, c=0, words=4, mod=0):
        dst, a, b, c = (self.addr(x) for x in (dst, a, b, c))
        vw = words + 1
        ins = Instr("MUL", op, dst=dst, src_a=a, src_b=b, src_c=c, mod_sel=mod, words=words)
        if op in ("AB", "ABPC", "ABMC"):
            ins.f.update(span_a=span(a, vw), span_b=span(b, vw), span_dst=span(dst, vw))
            ins.reads = [(a, vw), (b, vw)]
            ins.writes = [(dst, vw)]
            if op != "AB":
                ins.f["span_c"] = span(c, vw)
                ins.reads.append((c, vw))
        elif op == "LDMOD":
            ins.f.update(span_a=span(a, vw), span_b=span(b, 1))
            ins.reads = [(a, vw), (b, 1)]
        self.code.append(ins)
        return ins

    def as_(self, op, dst=0, a=0, b=0, words=4, mod=0, imm=0, guard=0, index=0, counter=0):
        dst, a, b = (self.addr(x) for x in (dst, a, b))
        vw = words + 1
        ins = Instr("AS", op, dst=dst, src_a=a, src_b=b, mod_sel=mod, words=words, imm=imm,
                    guard=guard, index=index, counter=counter)
        if op in ("ADD", "SUB", "SEL", "CMP"):
            ins.f.update(span_a=span(a, vw), span_b=span(b, vw))
            ins.reads = [(a, vw), (b, vw)]
        elif op in ("DBL", "COPY", "CANON"):
            ins.f["span_a"] = span(a, vw)
            ins.reads = [(a, vw)]
            if guard:
                ins.f["span_b"] = span(b, vw)
                ins.reads.append((b, vw))
        elif op == "SCAN":
            entries = (imm & 0xF) + 1
            coords = ((imm >> 4) & 0x3) + 1
            ins.f["span_a"] = span(a, entries * coords * vw)
            ins.f["span_b"] = span(b, vw)
            ins.reads = [(a, entries * coords * vw), (b, vw)]
        if op == "SCAN":
            coords = ((imm >> 4) & 0x3) + 1
            ins.f["span_dst"] = span(dst, coords * vw)
            ins.writes = [(dst, coords * vw)]
        elif op not in ("CMP", "CLEAR"):
            ins.f["span_dst"] = span(dst, vw)
            ins.writes = [(dst, vw)]
        if op in ("SCAN", "SEL"):
            ins.reads.append((DIGIT_PORT, 1))
            ins.writes.append((DIGIT_PORT, 1))
        self.code.append(ins)
        return ins

    def sc(self, op, k=0, r=0, m=0, words=4, imm=0, reg_sel=0, index=0, counter=0):
        k, r, m = (self.addr(x) for x in (k, r, m))
        ins = Instr("SC", op, src_a=k, src_b=r, src_c=m, mod_sel=reg_sel, words=words,
                    imm=imm, index=index, counter=counter)
        if op == "BLIND":
            ins.f.update(span_a=span(k, words + 1), span_b=span(r, 1), span_c=span(m, words + 1))
            ins.reads = [(k, words + 1), (r, 1), (m, words + 1)]
            ins.writes = [(SCALAR_REG, 1)]
        elif op in SC_WORD_OPS:
            ins.f.update(dst=m, span_a=span(k, 1), span_dst=span(m, 1))
            ins.reads = [(k, 1)]
            if op == "LOWMUL":
                ins.f["span_b"] = span(r, 1)
                ins.reads.append((r, 1))
            ins.writes = [(m, 1)]
        else:
            ins.reads = [(SCALAR_REG, 1), (DIGIT_PORT, 1)]
            ins.writes = [(DIGIT_PORT, 1)]
        self.code.append(ins)
        return ins

    # SCHEDULED BLOCKS
    def begin_block(self):
        self.block_start = len(self.code)

    def end_block(self):
        block = self.code[self.block_start:]
        del self.code[self.block_start:]
        self.code += schedule(block)

    def resolve(self):
        for ins in self.code:
            if ins.label is not None:
                ins.f["target"] = self.labels[ins.label]


# TIMING MODEL
# Unit latencies as seen in sequencer bench traces. The model steers the order
# of scheduled blocks; the scoreboard keeps any order correct.
MUL_WB = 47  # product issue to write-back
MUL_FWD = 42  # forwarded operand's write-back to the product's write-back
MUL_REL = 4
MUL_SLOTS = 10
SC_WORD = 72  # word operation issue to write-back
AS_WB_TWO = 5
AS_WB_ONE = 4
AS_REL = 2
ABC_EXTRA = 6  # AB +/- C through the add/subtract unit
SCAN_PER_READ = 1
TAGS = 16


class Timing:
    def __init__(self, code):
        self.code = code
        self.writers = []  # (range, wb cycle, forwardable, dst)
        self.readers = []  # (range, rel cycle)
        self.unit_free = {"MUL": 0, "AS": 0, "SC": 0}
        self.mul_done = []  # write-back cycles of products in flight
        self.tags = []
        self.now = 0
        self.last_done = 0

    def issue(self, ins):
        self.commit(ins, self.probe(ins))

    def probe(self, ins):
        """Earliest issue cycle of ins after everything issued so far."""
        t = self.now + 1
        for w in ins.reads:
            for rng, wb, fwd, dst in self.writers:
                if overlaps(w, rng) and wb >= t:
                    if not (ins.kind == "MUL" and ins.op in ("AB", "ABPC", "ABMC") and fwd
                            and dst == w[0] and w[0] in (ins.f["src_a"], ins.f["src_b"])):
                        t = max(t, wb + 1)
        for w in ins.writes:
            for rng, wb, _, _ in self.writers:
                if overlaps(w, rng):
                    t = max(t, wb + 1)
            for rng, rel in self.readers:
                if overlaps(w, rng):
                    t = max(t, rel + 1)
        t = max(t, self.unit_free[ins.kind])
        live = sorted(x for x in self.tags if x >= t)
        if len(live) >= TAGS:
            t = max(t, live[len(live) - TAGS] + 1)
        if ins.kind == "MUL" and ins.op != "LDMOD":
            busy = sorted(x for x in self.mul_done if x >= t)
            if len(busy) >= MUL_SLOTS:
                t = max(t, busy[len(busy) - MUL_SLOTS] + 1)
        return t

    def forwarded(self, ins, t):
        found = []
        if ins.kind == "MUL" and ins.op in ("AB", "ABPC", "ABMC"):
            for w in ins.reads:
                for rng, wb, fwd, dst in self.writers:
                    if (overlaps(w, rng) and wb >= t and fwd and dst == w[0]
                            and w[0] in (ins.f["src_a"], ins.f["src_b"])):
                        found.append(wb)
        return found

    def commit(self, ins, t):
        forwarded = self.forwarded(ins, t)
        if ins.kind == "MUL":
            interval = max(1, 2 * ins.f["words"] ** 2 // 8)
            self.unit_free["MUL"] = t + (interval if ins.op != "LDMOD" else 8)
            wb = max([t + MUL_WB] + [x + MUL_FWD for x in forwarded])
            if ins.op in ("ABPC", "ABMC"):
                wb += ABC_EXTRA
            rel = t + MUL_REL
            self.mul_done.append(wb)
        elif ins.kind == "AS":
            if ins.op == "SCAN":
                reads = ins.reads[0][1] // (ins.f["words"] + 1) + 3
                self.unit_free["AS"] = t + reads * SCAN_PER_READ
                wb = t + reads * SCAN_PER_READ + AS_WB_ONE
                rel = t + reads * SCAN_PER_READ
            else:
                two = ins.op in ("ADD", "SUB", "SEL", "CMP")
                self.unit_free["AS"] = t + (2 if two else 1)
                wb = t + (AS_WB_TWO if two else AS_WB_ONE)
                rel = t + AS_REL
        else:
            word = ins.op in SC_WORD_OPS
            self.unit_free["SC"] = t + (SC_WORD if word else 1)
            wb = t + (120 if ins.op == "BLIND" else SC_WORD if word else 3)
            rel = t + 2
        self.tags.append(wb)
        fwd = ins.kind == "MUL" and ins.op == "AB"
        for w in ins.writes:
            self.writers.append((w, wb, fwd, w[0]))
        for r in ins.reads:
            self.readers.append((r, rel))
        self.now = t
        self.last_done = max(self.last_done, wb)
        if len(self.writers) > 400:
            self.writers = [x for x in self.writers if x[1] >= t - 1]
            self.readers = [x for x in self.readers if x[1] >= t - 1]
            self.tags = [x for x in self.tags if x >= t - 1]
            self.mul_done = [x for x in self.mul_done if x >= t - 1]

    def sync(self):
        self.now = max(self.now, self.last_done) + 2

    def run(self, entry, marks=None):
        pc = entry
        marks = marks or {}
        counters = [0] * 4
        stack = []
        while True:
            if pc in marks:
                print(f"  {marks[pc]} at {self.now}")
            ins = self.code[pc]
            pc += 1
            if ins.kind != "CTL":
                self.issue(ins)
                continue
            op = ins.op
            if op == "END":
                self.sync()
                return self.now + 6
            if op in ("SYNC", "FAULT_IF", "ZERO_IF", "INVALID_IF", "REJECT_IF", "JMP_IF"):
                self.sync()
            elif op == "SETC":
                counters[ins.f["counter"]] = ins.f["imm"]
            elif op == "LOOP":
                counters[ins.f["counter"]] -= 1
                if counters[ins.f["counter"]]:
                    pc = ins.f["target"]
                    self.now += 2
            elif op == "JMP":
                pc = ins.f["target"]
                self.now += 2
            elif op == "CALL":
                stack.append(pc)
                pc = ins.f["target"]
                self.now += 2
            elif op == "RET":
                pc = stack.pop()
                self.now += 2




# SCHEDULER
def overlaps(first, second):
    return first[0] < second[0] + second[1] and second[0] < first[0] + first[1]


def ready_latency(producer, consumer, addr):
    if producer.kind == "MUL":
        if producer.op == "AB":
            forwarded = (consumer.kind == "MUL" and consumer.op in ("AB", "ABPC", "ABMC")
                         and addr in (consumer.f["src_a"], consumer.f["src_b"])
                         and addr == producer.f["dst"])
            return MUL_FWD if forwarded else MUL_WB + 1
        return MUL_WB + ABC_EXTRA + 1
    if producer.kind == "AS":
        return 36 if producer.op == "SCAN" else AS_WB_TWO + 1
    if producer.op in SC_WORD_OPS:
        return SC_WORD + 1
    return 120 if producer.op == "BLIND" else 3


def schedule(block, state=None):
    """Reorder a straight-line block so an in-order issue stalls least."""
    count = len(block)
    deps = [[] for _ in range(count)]
    for j, later in enumerate(block):
        for i in range(j):
            earlier = block[i]
            latency = None
            for w in later.reads:
                for x in earlier.writes:
                    if overlaps(w, x):
                        latency = max(latency or 0, ready_latency(earlier, later, w[0]))
            for w in later.writes:
                for x in earlier.writes:
                    if overlaps(w, x):
                        latency = max(latency or 0, ready_latency(earlier, later, -1))
                for x in earlier.reads:
                    if overlaps(w, x):
                        latency = max(latency or 0, 3)
            if latency is not None:
                deps[j].append((i, latency))
    succs = [[] for _ in range(count)]
    for j in range(count):
        for i, latency in deps[j]:
            succs[i].append((j, latency))
    priority = [0] * count
    for i in reversed(range(count)):
        priority[i] = max([latency + priority[j] for j, latency in succs[i]], default=0)

    timing = state or Timing([])
    done = set()
    order = []
    waiting = set(range(count))
    while waiting:
        best = None
        for j in waiting:
            if any(i not in done for i, _ in deps[j]):
                continue
            start = timing.probe(block[j])
            key = (start, -priority[j], j)
            if best is None or key < best[0]:
                best = (key, j, start)
        _, j, start = best
        timing.commit(block[j], start)
        done.add(j)
        order.append(j)
        waiting.remove(j)
    return [block[j] for j in order]


def load_source(path):
    folder = os.path.dirname(os.path.abspath(path))
    if folder not in sys.path:
        sys.path.insert(0, folder)
    spec = importlib.util.spec_from_file_location(os.path.basename(path)[:-3], path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def entries(module):
    """(opcode, size, length, entry label) of every program a source defines.

    A source with one program gives PROGRAM and LENGTH and starts at its first
    instruction. A source that shares code between programs lists PROGRAMS instead.
    """
    if hasattr(module, "PROGRAMS"):
        return module.PROGRAMS
    return [(module.PROGRAM[0], module.PROGRAM[1], module.LENGTH, None)]


def assemble(sources):
    """Assemble every source into one ROM; return (code, programs)."""
    code = []
    programs = []
    for path in sources:
        module = load_source(path)
        asm = Asm(module.FIRST_SLOT)
        module.build(asm)
        asm.resolve()
        base = len(code)
        for ins in asm.code:
            if ins.kind == "CTL" and ins.op in ("JMP", "CALL", "LOOP", "JMP_IF"):
                ins.f["target"] += base
        code += asm.code
        for op, size, length, label in entries(module):
            programs.append({"name": op + "_" + size, "op": OPCODES[op], "size": SIZES[size],
                             "entry": base + (asm.labels[label] if label else 0), "base": base,
                             "length": length, "asm": asm})
    assert len(code) <= (1 << PC_BITS), "microcode ROM full"
    return code, programs


def emit_labels(programs):
    """Label and register addresses of every program, for benches that reach into a run."""
    lines = ["", "  // PROGRAM LABELS AND REGISTERS"]
    for prog in programs:
        asm = prog["asm"]
        for name, pc in sorted(asm.labels.items()):
            lines.append(f"  localparam int unsigned LABEL_{prog['name']}_{name.upper()} = "
                         f"{prog['base'] + pc};")
        for name, addr in sorted(asm.regs.items()):
            lines.append(f"  localparam int unsigned REG_{prog['name']}_{name.upper()} = {addr};")
    return lines


def emit(code, programs, sources, labels=False):
    index_bits = max(1, (len(code) - 1).bit_length())
    depth = 1 << index_bits
    code = code + [Instr("CTL", "END") for _ in range(depth - len(code))]
    lines = [
        "// Generated by scripts/ucode_asm.py from " + ", ".join(sources) + ", do not edit",
        "package msl_ucode_pkg;",
        "  import msl_pkg::*;",
        "",
        f"  localparam int unsigned PC_BITS = {PC_BITS};",
        f"  localparam int unsigned SPAN_BITS = {SPAN_BITS};",
        f"  localparam int unsigned SB_SLOT_WORDS = {SLOT_WORDS};  // scoreboard granule",
        f"  localparam int unsigned SB_SLOTS = {CTX_WORDS // SLOT_WORDS};",
        f"  localparam int unsigned UCODE_INDEX_BITS = {index_bits};",
        f"  localparam int unsigned UCODE_DEPTH = {depth};",
        f"  localparam int unsigned NUM_PROGRAMS = {len(programs)};",
        "",
        "  typedef logic [PC_BITS-1:0] pc_t;",
        "  typedef logic [SPAN_BITS-1:0] span_t;",
        "",
        "  // INSTRUCTION KINDS AND CONTROL OPERATIONS",
        "  typedef enum logic [1:0] {",
        "    UC_CTL = 2'd0,",
        "    UC_MUL = 2'd1,",
        "    UC_AS  = 2'd2,",
        "    UC_SC  = 2'd3",
        "  } uc_kind_e;",
        "",
        "  typedef enum logic [3:0] {",
    ]
    ctl = list(CTL_OPS.items())
    for index, (name, value) in enumerate(ctl):
        sep = "," if index + 1 < len(ctl) else ""
        lines.append(f"    CTL_{name} = 4'd{value}{sep}")
    lines += [
        "  } uc_ctl_e;",
        "",
        "  // INSTRUCTION WORD",
        "  typedef struct packed {",
        "    uc_kind_e   kind;",
        "    logic [3:0] op;        // uc_ctl_e, mul_op_e, as_op_e or sc_op_e",
        "    ctx_addr_t  dst;",
        "    ctx_addr_t  src_a;     // scalar unit: k",
        "    ctx_addr_t  src_b;     // scalar unit: r",
        "    ctx_addr_t  src_c;     // scalar unit: m",
        "    logic       mod_sel;   // scalar unit: reg_sel",
        "    words_t     words;",
        "    logic [9:0] imm;",
        "    logic [1:0] counter;",
        "    logic       index;     // add the counter to imm",
        "    logic       guard;     // write zeros unless the status is still OK",
        "    pc_t        target;",
        "    span_t      span_a;    // slots read or written, zero for none",
        "    span_t      span_b;",
        "    span_t      span_c;",
        "    span_t      span_dst;",
        "  } uc_instr_t;",
        "",
        "  // PROGRAM TABLE",
        "  typedef struct packed {",
        "    opcode_e   op;",
        "    size_e     size;",
        "    pc_t       entry;",
        "    logic [REMAINING_BITS-1:0] length;  // cycles from start to done",
        "  } uc_prog_t;",
        "",
        "  localparam uc_prog_t UCODE_PROGRAMS[NUM_PROGRAMS] = '{",
    ]
    for index, prog in enumerate(programs):
        sep = "," if index + 1 < len(programs) else ""
        lines.append(f"      '{{op: opcode_e'(8'h{prog['op']:02x}), size: size_e'(8'h{prog['size']:02x}), "
                     f"entry: pc_t'({prog['entry']}), length: {prog['length']}}}{sep}  // {prog['name']}")
    lines += ["  };", "", "  // MICROCODE ROM",
              f"  localparam uc_instr_t UCODE_ROM[UCODE_DEPTH] = '{{"]
    digits = (WIDTH + 3) // 4
    for index, ins in enumerate(code):
        sep = "," if index + 1 < len(code) else ""
        lines.append(f"      {WIDTH}'h{ins.encode():0{digits}x}{sep}  // {index:4d} {ins.text()}")
    lines += ["  };"]
    if labels:
        lines += emit_labels(programs)
    lines += ["", "endpackage", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("sources", nargs="+")
    parser.add_argument("--out", default="rtl/pkg/msl_ucode_pkg.sv")
    parser.add_argument("--labels", action="store_true",
                        help="also list label and register addresses")
    args = parser.parse_args()
    code, programs = assemble(args.sources)
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write(emit(code, programs, args.sources, args.labels))
    for prog in programs:
        print(f"{prog['name']}: entry {prog['entry']}, {len(prog['asm'].code)} instructions "
              "in its source", file=sys.stderr)


if __name__ == "__main__":
    main()
