#!/usr/bin/env python3
"""VECTOR commands and what the sequencer must make of them, from the interface specification.

Writes one case file for the fnp_cmd testbench: the ring image, the expected
scoreboard item of every command that enters the scoreboard (kind, error code
and regions), the expected vector-queue payload of every legal VECTOR, and
ordering expectations. Everything follows the sections VECTOR, Vector unit
and Ordering and retirement of the specification, and nothing is taken from
the RTL.
"""

import argparse
import random

OP_PARAM = 2
OP_CONFIG = 3
OP_CONTRACT = 4
OP_DMA_LOAD = 5
OP_DMA_STORE = 6
OP_VECTOR = 7
OP_BARRIER = 8

ERR_NONE = 0
ERR_FORMAT = 2
ERR_FIELD = 3
ERR_OVERLAP = 4

# Scoreboard kinds as the testbench numbers them
KIND_CONTRACT = 0
KIND_LOAD = 1
KIND_STORE = 2
KIND_VECTOR = 3
KIND_ILLEGAL = 4

SPACE_NONE = 0
SPACE_DRAM = 1
SPACE_UMEM = 2
SPACE_ACC = 3

BF16, FP32, INT8, RSVD = 0, 1, 2, 3
ACT, WGT, GRAD, ACCUM = 4, 5, 6, 7
SIZE = {BF16: 2, FP32: 4, INT8: 1}

X, Y, U, V, Z, Z2, Z3 = range(7)
INPUTS = (X, Y, U, V)
OUTPUTS = (Z, Z2, Z3)

COPY, ADD, SUB, MUL, FMA, MIN, MAX, SCALE, AXPY, DIV, SQRT, QUANT, DEQUANT, SGD, ADAMW = range(15)
RESERVED_OP = 15

# Operation: (operands, scalar count), the table of the section Operations
OPERATIONS = {
    COPY: ((X, Z), 0), ADD: ((X, Y, Z), 0), SUB: ((X, Y, Z), 0), MUL: ((X, Y, Z), 0),
    FMA: ((X, Y, U, Z), 0), MIN: ((X, Y, Z), 0), MAX: ((X, Y, Z), 0), SCALE: ((X, Z), 1),
    AXPY: ((X, Y, Z), 1), DIV: ((X, Y, Z), 0), SQRT: ((X, Z), 0), QUANT: ((X, Z, Z2), 0),
    DEQUANT: ((X, Y, Z), 0), SGD: ((X, Y, U, Z, Z2), 3), ADAMW: ((X, Y, U, V, Z, Z2, Z3), 7),
}

PARAM_WORDS = 15
COPIED_SCALARS = 8
LIMIT = 0xFFFF


def used_operands(op):
    return OPERATIONS[op][0] if op in OPERATIONS else ()


def allowed(op, role):
    """Formats an operation takes or writes in a role (section Operations)."""
    if op == QUANT:
        return {X: {BF16, FP32}, Z: {INT8}, Z2: {FP32}}[role]
    if op == DEQUANT:
        return {X: {INT8}, Y: {FP32}, Z: {BF16, FP32}}[role]
    if op in (SGD, ADAMW):
        return {BF16, FP32}
    return {BF16, FP32, INT8}


def is_scale(op, role):
    return (op == QUANT and role == Z2) or (op == DEQUANT and role == Y)


def resolve(code, prec):
    if code >= ACT:
        return (prec >> (2 * (code - ACT))) & 3
    return code


def ceil_div(a, b):
    return -(-a // b)


def row_words(op, role, fmt, cols):
    if is_scale(op, role):
        return ceil_div(ceil_div(cols, 32), 4)
    return ceil_div(cols * SIZE.get(fmt, 4), 16)


class Vector:
    """One VECTOR command's fields as software writes them."""

    def __init__(self, op, p, rows, cols, operands, formats):
        self.op, self.p, self.rows, self.cols = op, p, rows, cols
        self.operands = list(operands)     # seven (base, pitch)
        self.formats = list(formats)       # seven format codes

    def words(self):
        w = [0] * 16
        w[0] = OP_VECTOR | (self.op << 4) | (self.p << 8)
        w[1] = self.rows | (self.cols << 16)
        for role, (base, pitch) in enumerate(self.operands):
            w[2 + role] = base | (pitch << 16)
        for role, code in enumerate(self.formats):
            w[9] |= code << (3 * role)
        return w


def decode(vec, prec, params):
    """Error code, the payload of a legal command, and its regions as (space, first, last)."""
    used = used_operands(vec.op)
    fmt = {role: resolve(vec.formats[role], prec) for role in used}
    words = {role: row_words(vec.op, role, fmt[role], vec.cols) for role in used}
    last = {role: vec.operands[role][0] + (vec.rows - 1) * vec.operands[role][1] + words[role] - 1
            for role in used}

    def field_bad():
        if vec.rows == 0 or vec.cols == 0:
            return True
        if vec.p + OPERATIONS[vec.op][1] > PARAM_WORDS:
            return True
        for role in used:
            if role in OUTPUTS and vec.rows > 1 and vec.operands[role][1] < words[role]:
                return True
            if last[role] > LIMIT:
                return True
        return False

    def overlap_bad():
        for out in (r for r in OUTPUTS if r in used):
            for other in used:
                if other == out or (other in OUTPUTS and other > out):
                    continue
                shares = (vec.operands[out][0] <= last[other]
                          and vec.operands[other][0] <= last[out])
                same = (other in INPUTS and vec.operands[out] == vec.operands[other]
                        and words[out] == words[other])
                if shares and not same:
                    return True
        return False

    if vec.op == RESERVED_OP:
        err = ERR_FIELD
    elif any(fmt[role] not in allowed(vec.op, role) for role in used):
        err = ERR_FORMAT
    elif field_bad():
        err = ERR_FIELD
    elif overlap_bad():
        err = ERR_OVERLAP
    else:
        err = ERR_NONE
    if err:
        return err, None, None

    operands = []
    for role in range(7):
        if role in used:
            operands.append((1, fmt[role], vec.operands[role][0], vec.operands[role][1]))
        else:
            operands.append((0, 0, 0, 0))
    scalars = [params[vec.p + j] if vec.p + j < PARAM_WORDS else 0 for j in range(COPIED_SCALARS)]
    payload = (vec.op, vec.rows, vec.cols, operands, scalars)
    reads = [(SPACE_UMEM, vec.operands[r][0], last[r]) if r in used else None for r in INPUTS]
    writes = [(SPACE_UMEM, vec.operands[r][0], last[r]) if r in used else None for r in OUTPUTS]
    return ERR_NONE, payload, (reads, writes)


def region_words(space, first, length):
    """Low and high word of a declared region, first and length in granules."""
    base = first * 16
    return base & 0xFFFFFFFF, ((base >> 32) & 0xFF) | (length << 8) | (space << 30)


def dma_words(index, store, read, write):
    """A one-row DMA command. Its DRAM address is its index, as the testbench expects."""
    w = [0] * 16
    w[0] = OP_DMA_STORE if store else OP_DMA_LOAD
    w[1] = index
    w[3] = 16
    w[4] = 0x0001_0001
    w[5] = 0x0000_0001
    w[12], w[13] = region_words(*read)
    w[14], w[15] = region_words(*write)
    return w


def contract_words(read, write):
    """One-step WS contraction that drains to BF16, with the given regions."""
    w = [0] * 16
    w[0] = OP_CONTRACT | (1 << 12) | (1 << 18) | (FP32 << 25)
    w[3] = 1 << 25
    w[6] = 1 | (1 << 5) | (1 << 13) | (1 << 18)
    w[7] = 1
    w[8], w[9] = region_words(*read)
    w[12], w[13] = region_words(*write)
    return w


def span(region):
    """A declared region (space, first granule, length) as (space, first, last)."""
    space, first, length = region
    return (space, first, first + length - 1) if space else None


class Program:
    def __init__(self, rng):
        self.rng = rng
        self.commands = []
        self.items = []        # (index, kind, err, reads, writes)
        self.payloads = []     # (index, payload)
        self.rules = []        # text lines
        self.prec = 0
        self.params = [0] * PARAM_WORDS

    def index(self):
        return len(self.commands)

    def param(self, values=None):
        if values is None:
            values = [self.rng.getrandbits(32) for _ in range(PARAM_WORDS)]
        self.params = list(values)
        self.commands.append([OP_PARAM] + self.params)

    def config(self, prec=None):
        if prec is None:
            prec = 0
            for field in range(4):
                prec |= self.rng.choice([BF16, FP32, INT8]) << (2 * field)
        self.prec = prec
        self.commands.append([OP_CONFIG, prec] + [0] * 14)

    def vector(self, vec):
        index = self.index()
        err, payload, regions = decode(vec, self.prec, self.params)
        self.commands.append(vec.words())
        if err:
            self.items.append((index, KIND_ILLEGAL, err, [None] * 4, [None] * 3))
            # Decode would run ahead of the stop and apply later PARAM and
            # CONFIG commands twice, so a BARRIER holds it back
            self.commands.append([OP_BARRIER] + [0] * 15)
        else:
            self.items.append((index, KIND_VECTOR, ERR_NONE, regions[0], regions[1]))
            self.payloads.append((index, payload))
        return index, err

    def dma(self, store, read, write):
        index = self.index()
        self.commands.append(dma_words(index, store, read, write))
        self.items.append((index, KIND_STORE if store else KIND_LOAD, ERR_NONE,
                           [span(read), None, None, None], [span(write), None, None]))
        return index

    def contract(self, read, write):
        index = self.index()
        self.commands.append(contract_words(read, write))
        self.items.append((index, KIND_CONTRACT, ERR_NONE, [span(read), None, None, None],
                           [span(write), None, None]))
        return index

    def write(self, path):
        with open(path, "w") as out:
            out.write(f"H {len(self.commands)}\n")
            for slot, words in enumerate(self.commands):
                text = "".join(f"{word & 0xFFFFFFFF:08x}" for word in reversed(words))
                out.write(f"C {slot} {text}\n")
            for index, kind, err, reads, writes in self.items:
                fields = []
                for region in list(reads) + list(writes):
                    fields += list(region) if region else [0, 0, 0]
                out.write(f"I {index} {kind} {err} " + " ".join(str(v) for v in fields) + "\n")
            for index, (op, rows, cols, operands, scalars) in self.payloads:
                fields = [op, rows, cols]
                for operand in operands:
                    fields += list(operand)
                text = " ".join(str(v) for v in fields)
                out.write(f"V {index} {text} " + " ".join(f"{s:08x}" for s in scalars) + "\n")
            for line in self.rules:
                out.write(line + "\n")
            out.write("E\n")


def legal_format(rng, op, role):
    """A format code that resolves to an allowed format, directly or through a class."""
    return rng.choice(sorted(allowed(op, role)))


def random_vector(rng, prog, window):
    """A random VECTOR, legal most of the time, with operands laid out one after another."""
    op = RESERVED_OP if rng.random() < 0.03 else rng.randrange(15)
    used = used_operands(op)
    rows = rng.choice([1, 1, 2, 3, 4, rng.randint(1, 12)])
    cols = rng.choice([1, 7, 8, 9, 31, 32, 33, 127, 128, 129, rng.randint(1, 300)])
    scalars = OPERATIONS.get(op, ((), 0))[1]
    p = rng.randint(0, PARAM_WORDS - scalars) if rng.random() < 0.9 else rng.randrange(16)
    formats = []
    for role in range(7):
        if role in used and rng.random() < 0.95:
            code = legal_format(rng, op, role)
            # Same format through a precision class when one supplies it
            classes = [c for c in (ACT, WGT, GRAD, ACCUM) if resolve(c, prog.prec) == code]
            if classes and rng.random() < 0.4:
                code = rng.choice(classes)
            formats.append(code)
        else:
            formats.append(rng.randrange(8))
    operands = []
    cursor = rng.randrange(window)
    for role in range(7):
        fmt = resolve(formats[role], prog.prec)
        words = row_words(op, role, fmt, cols) if fmt != RSVD else 1
        pitch = words + rng.choice([0, 0, 1, 3, rng.randrange(16)])
        if rng.random() < 0.05:
            pitch = rng.randrange(1 << 16)
        operands.append([cursor & 0xFFFF, pitch])
        cursor += rows * pitch + rng.randrange(4)
    # In place, or a deliberate collision
    inputs = [r for r in used if r in INPUTS]
    outputs = [r for r in used if r in OUTPUTS]
    if outputs and inputs and rng.random() < 0.3:
        out, inp = rng.choice(outputs), rng.choice(inputs)
        operands[out] = list(operands[inp])
        if rng.random() < 0.3:
            operands[out][1] += 1
    if rng.random() < 0.05:
        operands[rng.choice(range(7))][0] = rng.randrange(window)
    if rng.random() < 0.03:
        rows = 0
    if rng.random() < 0.03:
        cols = 0
    if rng.random() < 0.04:
        operands[rng.choice(used or (X,))][0] = 0xFFFF - rng.randrange(4)
    return Vector(op, p, rows, cols, [tuple(o) for o in operands], formats)


def directed_vectors():
    """Cases at each boundary of the checks and their order, as (title, Vector)."""
    cases = []
    plain = [(0x100, 4), (0x200, 4), (0x300, 4), (0x400, 4), (0x500, 4), (0x600, 4), (0x700, 4)]
    fp32 = [FP32] * 7

    def vec(op=ADAMW, p=0, rows=2, cols=16, operands=None, formats=None):
        return Vector(op, p, rows, cols, operands or plain, formats or fp32)

    def moved(role, base, pitch=None, ops=None):
        ops = list(ops or plain)
        ops[role] = (base, ops[role][1] if pitch is None else pitch)
        return ops

    quant = [BF16, RSVD, RSVD, RSVD, INT8, FP32, RSVD]
    quant_rows = moved(X, 0x100, 17, ops=moved(Z, 0x500, 9, ops=moved(Z2, 0x600, 2)))
    for op in range(15):
        cases.append((f"op {op}", vec(op=op, formats=[
            sorted(allowed(op, r))[0] if r in used_operands(op) else RSVD for r in range(7)])))
    cases += [
        ("reserved op over bad formats", vec(op=RESERVED_OP, formats=[RSVD] * 7)),
        ("bad format over zero rows", vec(rows=0, formats=[INT8] + [FP32] * 6)),
        ("reserved format in Z3", vec(formats=[FP32] * 6 + [RSVD])),
        ("unused operand with a reserved format", vec(op=COPY, formats=[FP32, RSVD, RSVD, RSVD,
                                                                        FP32, RSVD, RSVD])),
        ("zero columns over an overlap", vec(cols=0, operands=moved(Z, 0x101))),
        ("zero rows", vec(rows=0)),
        ("scalars up to P[14]", vec(p=8)),
        ("scalars past P[14]", vec(p=9)),
        ("SCALE at P[14]", vec(op=SCALE, p=14, formats=[BF16, RSVD, RSVD, RSVD, INT8, RSVD, RSVD])),
        ("output pitch below its row words", vec(operands=moved(Z2, 0x600, 3))),
        ("one row with a small pitch", vec(rows=1, operands=moved(Z2, 0x600, 0))),
        ("input pitch below its row words", vec(operands=moved(X, 0x100, 0))),
        ("last word at the limit", vec(operands=moved(Z3, 0xFFFF - 7))),
        ("last word past the limit", vec(operands=moved(Z3, 0xFFFF - 6))),
        ("limit over an overlap", vec(operands=moved(Z3, 0xFFFF - 6, ops=moved(Z, 0x102)))),
        ("rows times pitch past the limit", vec(rows=0x4000, operands=[(0x10 * r, 4)
                                                                       for r in range(7)])),
        ("in place", vec(operands=moved(Z, 0x100, ops=moved(Z2, 0x300, ops=moved(Z3, 0x400))))),
        ("in place with another pitch", vec(operands=moved(Z, 0x100, 5))),
        ("in place with other row words", vec(formats=[BF16] + [FP32] * 6,
                                              operands=moved(Z, 0x100))),
        ("output on the last word of an input", vec(operands=moved(Z, 0x100 + 7))),
        ("output past the last word of an input", vec(operands=moved(Z, 0x100 + 8))),
        ("output inside another input's rows", vec(rows=4, operands=moved(Z, 0x100 + 2, 8,
                                                                          ops=moved(X, 0x100, 8)))),
        ("two outputs in one place", vec(operands=moved(Z2, 0x500))),
        ("QUANT scale row", vec(op=QUANT, cols=129, rows=3, formats=quant, operands=quant_rows)),
        ("QUANT scale pitch below its words", vec(op=QUANT, cols=129, rows=3, formats=quant,
                                                  operands=moved(Z2, 0x600, 1, ops=quant_rows))),
        ("DEQUANT in the wrong formats", vec(op=DEQUANT, formats=[BF16, FP32, RSVD, RSVD, BF16,
                                                                  RSVD, RSVD])),
        ("DEQUANT scale read in place of its output", vec(op=DEQUANT, cols=300, rows=1,
                                                          formats=[INT8, FP32, RSVD, RSVD, FP32,
                                                                   RSVD, RSVD],
                                                          operands=moved(Z, 0x200, 4))),
    ]
    return cases


def scenario_decode(prog, rng, count, window):
    prog.param()
    prog.config()
    for title, vec in directed_vectors():
        prog.rules.append(f"# {prog.index()} {title}")
        prog.vector(vec)
    for _ in range(count):
        choice = rng.random()
        if choice < 0.08:
            prog.param()
        elif choice < 0.14:
            prog.config()
        elif choice < 0.3:
            first = rng.randrange(window)
            umem = (SPACE_UMEM, first, rng.randint(1, 64))
            dram = (SPACE_DRAM, 0x1000 + prog.index() * 4, 4)
            store = rng.random() < 0.5
            prog.dma(store, umem if store else dram, dram if store else umem)
        else:
            prog.vector(random_vector(rng, prog, window))


def scenario_order(prog):
    """Directed ordering cases. W a b: b issues after a retired. O a b: b issues before a retires.

    Issue is in index order, so every command that must overlap an earlier one
    comes before the next command that has to wait.
    """
    prog.param([0x3F80_0000 + n for n in range(PARAM_WORDS)])
    prog.config(0)
    slow = 400
    none = (0, 0)

    # DMA_STORE of a moment right after an ADAMW, updated in place
    adamw = prog.vector(Vector(ADAMW, 0, 4, 64, [(0x000, 16), (0x040, 16), (0x080, 16),
                                                 (0x0C0, 16), (0x000, 16), (0x080, 16),
                                                 (0x0C0, 16)], [FP32] * 7))[0]
    prog.rules.append(f"L {adamw} {slow}")
    beside = prog.dma(False, (SPACE_DRAM, 0x8000, 4), (SPACE_UMEM, 0x100, 4))
    prog.rules.append(f"O {adamw} {beside}")
    store = prog.dma(True, (SPACE_UMEM, 0x080, 64), (SPACE_DRAM, 0x10000, 64))
    prog.rules.append(f"W {adamw} {store}")

    # A VECTOR that reads a drained gradient waits for the CONTRACT that drains it
    contract = prog.contract((SPACE_UMEM, 0x1000, 16), (SPACE_UMEM, 0x2000, 8))
    reader = prog.vector(Vector(SCALE, 3, 2, 32, [(0x2004, 4), none, none, none, (0x3000, 4),
                                                   none, none], [BF16, 0, 0, 0, BF16, 0, 0]))[0]
    prog.rules.append(f"W {contract} {reader}")
    prog.rules.append(f"L {reader} {slow}")

    # Rows times pitch: the extent runs from the first word to the last word of the last row
    extent = prog.vector(Vector(COPY, 0, 4, 16, [(0x4000, 100), none, none, none, (0x5000, 2),
                                                  none, none], [BF16, 0, 0, 0, BF16, 0, 0]))[0]
    prog.rules.append(f"L {extent} {slow}")
    last = 0x4000 + 3 * 100 + 2 - 1
    past = prog.dma(False, (SPACE_DRAM, 0x20200, 1), (SPACE_UMEM, last + 1, 1))
    prog.rules.append(f"O {extent} {past}")
    slow_load = prog.dma(False, (SPACE_DRAM, 0x20300, 1), (SPACE_UMEM, 0x7000, 1))
    prog.rules.append(f"L {slow_load} {slow}")
    free = prog.vector(Vector(ADD, 0, 1, 8, [(0x6000, 1), (0x6001, 1), none, none, (0x6002, 1),
                                              none, none], [BF16, BF16, 0, 0, BF16, 0, 0]))[0]
    prog.rules.append(f"O {slow_load} {free}")
    on_last = prog.dma(False, (SPACE_DRAM, 0x20000, 1), (SPACE_UMEM, last, 1))
    prog.rules.append(f"W {extent} {on_last}")
    in_gap = prog.dma(False, (SPACE_DRAM, 0x20100, 1), (SPACE_UMEM, 0x4000 + 50, 1))
    prog.rules.append(f"W {extent} {in_gap}")
    reads_output = prog.dma(True, (SPACE_UMEM, 0x5000, 8), (SPACE_DRAM, 0x30000, 8))
    prog.rules.append(f"W {extent} {reads_output}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scenario", choices=["decode", "order"], default="decode")
    parser.add_argument("--count", type=int, default=300)
    parser.add_argument("--window", type=int, default=0x800,
                        help="unified-memory words that random operands start in")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    prog = Program(rng)
    if args.scenario == "decode":
        scenario_decode(prog, rng, args.count, args.window)
    else:
        scenario_order(prog)
    assert prog.index() <= 1024, "the ring holds 1024 commands"
    prog.write(args.out)


if __name__ == "__main__":
    main()
