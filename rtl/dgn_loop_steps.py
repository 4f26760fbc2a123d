#!/usr/bin/env python3
"""Writes dgn_loop_steps.v and dgn_loop_steps.vh, the step table of the loop processor.

Each job type is a list of steps below. A step names at most one memory
access, one accumulator operation, one product, one CORDIC action and a few
register loads, and says how the step counter moves on. The script lays the
fields out, resolves the labels and checks that no accumulator operation can
meet a product leaving the multiplier.

    python3 rtl/dgn_loop_steps.py rtl
"""
import sys
from pathlib import Path

# fields of a step word, lowest first
FIELDS = [
    ("FLOW", 3), ("COND", 5), ("TARGET", 9), ("DRAIN", 1),
    ("MEM", 2), ("KIND", 2), ("INDEX", 5), ("WSRC", 3), ("PRIORITY", 1),
    ("AOP", 11), ("ADYN", 2), ("ASRC", 10),
    ("MUL", 1), ("MA", 3), ("MB", 4), ("MTAG", 3),
    ("CORDIC", 3), ("ELOAD", 3), ("HLOAD", 2), ("SOP", 3), ("MISC", 5),
    ("LOOP_SET", 1), ("LOOP_STEP", 1),
]

CODES = {
    "FLOW": ["NEXT", "JUMP", "IF", "UNLESS", "WAIT", "DISPATCH", "END"],
    "COND": ["QUEUED", "TEST", "FLL", "TRACK", "DUAL", "CODE_ONLY", "ORDER3", "CODE_ORDER2",
             "AIDED", "ACC_NEGATIVE", "ACC_TOP", "CORDIC_IDLE", "SENT", "COMMAND_CLEAR",
             "LOOP_DONE"],
    "MEM": ["NONE", "READ", "WRITE"],
    "KIND": ["ROW", "JOB", "TEMP", "COEF"],
    "WSRC": ["ACC", "ACC_SAT", "ACC_HIGH", "GP", "LOCK", "GENERATION", "ZERO", "ACC_CLAMP"],
    "AOP": ["HOLD", "LOAD", "ADD", "SUBTRACT", "REVERSE", "SHIFT_ADD", "LEFT_ADD", "SATURATE",
            "WRAP", "LIMIT", "HALVE", "DOUBLE"],
    "ADYN": ["NONE", "ABSOLUTE", "NEGATE_FLIPPED"],
    "ASRC": ["ZERO", "READ", "READ_UNSIGNED", "READ_LOW31", "READ_HIGH", "Z_START", "E",
             "HALF_CYCLE", "NOMINAL", "LOG", "H"],
    "MA": ["READ_LOW", "READ_HIGH", "READ_HIGH_UNSIGNED", "SHORT", "POWER", "IN_PHASE",
           "QUADRATURE", "SCALE"],
    "MB": ["E_LOW", "E_HIGH", "E_LOW_SIGNED", "H", "SHORT", "POWER", "UNITY", "RATIO_LOW",
           "RATIO_HIGH"],
    "MTAG": ["LOAD", "ADD", "SUBTRACT", "SHIFT_ADD", "LEFT_ADD"],
    "CORDIC": ["NONE", "LOAD_X", "FLIP", "Y_SIGN", "ATAN", "FOLD", "PILOT", "LINEAR"],
    "ELOAD": ["NONE", "ACC", "SHORT_LOW", "SHORT_HIGH", "ZERO", "ROOT", "READ"],
    "HLOAD": ["NONE", "SHORT", "ACC", "COUNT"],
    "SOP": ["NONE", "SPREAD_FIRST", "SPREAD", "SHIFT_CODE", "SHIFT_PULLIN", "SHIFT_CN0"],
    "MISC": ["NONE", "HEADER", "TEST_STALE", "TEST_CN0_OFF", "TEST_POSITIVE", "TEST_DD_SMALL",
             "LOCK_READ", "LOCK_RESUME", "LOCK_INIT", "H_READ", "H_TOGGLE",
             "RATE_SEND", "RESULT_SEND", "HIT", "COUNT_UP",
             "COUNT_CLEAR", "CN0_ZERO", "CN0_MAX", "CN0_ACC", "LOCK_UPDATE", "ROOT_STEP",
             "STARTED", "COMMIT"],
}

# state rows of a channel, then the host registers at their window offsets
ROWS = {
    "W1C": 0, "W2C": 1, "W1D": 2, "GP": 3, "GN": 4, "LOCK": 5, "S2": 6, "S4_LOW": 7,
    "S4_HIGH": 8, "GENERATION": 9, "ACTIVE_CARRIER": 10, "ACTIVE_CODE": 11,
    "CARRIER_COEF0": 16, "CARRIER_COEF1": 17, "CARRIER_COEF2": 18, "CODE_COEF0": 19,
    "CODE_COEF1": 20, "CUSUM_DRIFT": 25, "CUSUM_THRESHOLD": 26, "LOCK_CONFIG": 27,
    "CN0_CONFIG": 31,
}
COEFS = {"C1": 0, "C0": 1}

# words of a job slot: header, the twelve sums, the four first-half prompts
JOB = {"HEADER": 0, "PEI": 1, "PEQ": 2, "PPI": 3, "PPQ": 4, "PLI": 5, "PLQ": 6, "DEI": 7,
       "DEQ": 8, "DPI": 9, "DPQ": 10, "DLI": 11, "DLQ": 12, "PI1": 13, "PQ1": 14, "DI1": 15,
       "DQ1": 16, "INIT_CARRIER": 1, "INIT_CODE": 2}

# working words of the running job; the new integrators reuse the second-half prompts of FLL
TEMPS = {"CA": 1, "CD": 2, "DD": 3, "GP": 4, "GN": 5, "PI2": 6, "PQ2": 7, "DI2": 8, "DQ2": 9,
         "CR": 10, "P": 11, "IN_PHASE": 12, "QUADRATURE": 13, "OUT_D": 14, "CODE": 14, "EA": 15,
         "W1C": 6, "W2C": 7, "W1D": 8}


class Program:
    def __init__(self):
        self.steps = []
        self.labels = {}

    def label(self, name):
        assert name not in self.labels, name
        self.labels[name] = len(self.steps)

    def step(self, read=None, write=None, op=None, mul=None, cordic="NONE", e="NONE", h="NONE",
             sop="NONE", misc="NONE", flow="NEXT", cond="QUEUED", to=None, drain=False,
             priority=False, loop_set=False, loop_step=False):
        word = {name: 0 for name, _ in FIELDS}
        if read or write:
            where = read if read else write[0]
            kind, index = where
            word["MEM"] = code("MEM", "READ" if read else "WRITE")
            word["KIND"] = code("KIND", kind)
            word["INDEX"] = index
            if write:
                word["WSRC"] = code("WSRC", write[1])
        if op:
            if op[0] in CODES["ADYN"]:
                word["ADYN"] = code("ADYN", op[0])
            else:
                word["AOP"] = one_hot("AOP", op[0])
            word["ASRC"] = one_hot("ASRC", op[1] if len(op) > 1 else "ZERO")
        if mul:
            word["MUL"] = 1
            word["MA"] = code("MA", mul[0])
            word["MB"] = code("MB", mul[1])
            word["MTAG"] = code("MTAG", mul[2])
        word["CORDIC"] = code("CORDIC", cordic)
        word["ELOAD"] = code("ELOAD", e)
        word["HLOAD"] = code("HLOAD", h)
        word["SOP"] = code("SOP", sop)
        word["MISC"] = code("MISC", misc)
        word["FLOW"] = code("FLOW", flow)
        word["COND"] = code("COND", cond)
        word["DRAIN"] = int(drain)
        word["PRIORITY"] = int(priority)
        word["LOOP_SET"] = int(loop_set)
        word["LOOP_STEP"] = int(loop_step)
        self.steps.append((word, to))

    def resolve(self):
        words = []
        for word, to in self.steps:
            if to is not None:
                word["TARGET"] = self.labels[to]
            words.append(word)
        return words


def code(field, name):
    return CODES[field].index(name)


def one_hot(field, name):
    """One bit per operation or operand, none for HOLD and ZERO."""
    index = CODES[field].index(name)
    return 0 if index == 0 else 1 << (index - 1)


def row(name):
    return ("ROW", ROWS[name])


def job(name):
    return ("JOB", JOB[name])


def temp(name):
    return ("TEMP", TEMPS[name])


def coef(name):
    return ("COEF", COEFS[name])


def long_product(p, multiplier_low, multiplier_high):
    """(read word x second operand) >>> 32 from four digit products, low digits first."""
    p.step(mul=("READ_LOW", multiplier_low, "LOAD"))
    p.step(mul=("READ_LOW", multiplier_high, "SHIFT_ADD"))
    p.step(mul=("READ_HIGH", multiplier_low, "ADD"))
    p.step(mul=("READ_HIGH", multiplier_high, "SHIFT_ADD"))


def atan(p, start):
    """x in the accumulator and y on the read port: both turned to the right half plane."""
    p.step(cordic="FLIP", op=("ABSOLUTE",))
    p.step(cordic="LOAD_X", op=("LOAD", "READ"))
    p.step(cordic="Y_SIGN", op=("NEGATE_FLIPPED",))
    p.step(cordic=start, op=("LOAD", "Z_START"))


def normalize(p, name):
    """Shifts the accumulator up to its top bit and loads lg of the value."""
    p.step(loop_set=True)
    p.label(name)
    p.step(flow="IF", cond="ACC_TOP", to=name + "_done")
    p.step(op=("DOUBLE",), loop_step=True, flow="JUMP", to=name)
    p.label(name + "_done")
    p.step(op=("LOAD", "LOG"))


def build():
    p = Program()

    # idle, header and dispatch
    p.label("idle")
    p.step(flow="WAIT", cond="QUEUED")
    p.step(read=job("HEADER"))
    p.step(misc="HEADER")
    p.step(flow="DISPATCH")

    # TRACK, FLL, COSTAS and coast: generation, aiding pair, lock row
    p.label("loop")
    p.step(read=row("GENERATION"))
    p.step(read=row("ACTIVE_CARRIER"), misc="TEST_STALE")
    p.step(read=row("ACTIVE_CODE"), priority=True, op=("LOAD", "READ"), flow="IF", cond="TEST",
           to="end")
    p.step(write=(temp("CA"), "ACC"), op=("LOAD", "READ"))
    p.step(write=(temp("CD"), "ACC"))
    p.step(read=row("LOCK"))
    p.step(misc="LOCK_READ", flow="IF", cond="FLL", to="fll")
    p.step(flow="IF", cond="CODE_ONLY", to="code_only")

    # pilot atan2, folded for COSTAS
    p.step(read=job("PPI"))
    p.step(read=job("PPQ"), op=("LOAD", "READ"))
    atan(p, "PILOT")
    p.step(flow="WAIT", cond="CORDIC_IDLE")
    p.step(e="ACC", flow="UNLESS", cond="DUAL", to="filter")

    # data atan on the folded prompt, then the CUSUM on the data minus pilot error
    p.step(read=job("DPI"))
    p.step(read=job("DPQ"), op=("LOAD", "READ"))
    atan(p, "FOLD")
    p.step(read=row("GP"))
    p.step(misc="H_READ")
    p.step(flow="WAIT", cond="CORDIC_IDLE")
    p.step(write=(temp("EA"), "ACC"))
    p.step(op=("ADD", "HALF_CYCLE"))
    p.step(op=("SUBTRACT", "E"))
    p.step(op=("WRAP",))
    p.step(write=(temp("DD"), "ACC"))
    p.step(read=row("GP"))
    p.step(read=row("CUSUM_DRIFT"), op=("ADD", "READ_LOW31"))
    p.step(op=("SUBTRACT", "READ"))
    p.step(op=("LIMIT",))
    p.step(write=(temp("GP"), "ACC"))
    p.step(read=row("GN"))
    p.step(read=temp("DD"), op=("LOAD", "READ"))
    p.step(read=row("CUSUM_DRIFT"), op=("SUBTRACT", "READ"))
    p.step(op=("SUBTRACT", "READ"))
    p.step(op=("LIMIT",))
    p.step(write=(temp("GN"), "ACC"))
    p.step(read=row("CUSUM_THRESHOLD"))
    p.step(op=("SUBTRACT", "READ"))
    p.step(flow="UNLESS", cond="ACC_NEGATIVE", to="toggle")
    p.step(read=temp("GP"))
    p.step(read=row("CUSUM_THRESHOLD"), op=("LOAD", "READ"))
    p.step(op=("SUBTRACT", "READ"))
    p.step(flow="UNLESS", cond="ACC_NEGATIVE", to="toggle")
    p.step(read=temp("GP"))
    p.step(op=("LOAD", "READ"))
    p.step(write=(row("GP"), "GP"))
    p.step(read=temp("GN"))
    p.step(op=("LOAD", "READ"))
    p.step(write=(row("GN"), "ACC"))
    p.step(read=temp("DD"))
    p.step(op=("LOAD", "READ"), flow="JUMP", to="mean")
    p.label("toggle")
    p.step(misc="H_TOGGLE", op=("LOAD", "ZERO"))
    p.step(write=(row("GP"), "GP"))
    p.step(write=(row("GN"), "ACC"))
    p.step(read=temp("EA"))
    p.step(op=("LOAD", "READ"))
    p.step(op=("ADD", "HALF_CYCLE"))
    p.step(op=("SUBTRACT", "E"))
    p.step(op=("WRAP",))
    p.label("mean")
    p.step(misc="TEST_DD_SMALL")
    p.step(flow="UNLESS", cond="TEST", to="filter")
    p.step(op=("HALVE",))
    p.step(op=("ADD", "E"))
    p.step(e="ACC")

    # carrier filter, ec in E
    p.label("filter")
    p.step(flow="UNLESS", cond="ORDER3", to="filter_c1")
    p.step(read=row("CARRIER_COEF2"))
    long_product(p, "E_LOW", "E_HIGH")
    p.step(read=row("W2C"), drain=True)
    p.step(op=("ADD", "READ"))
    p.step(write=(temp("W2C"), "ACC_SAT"))
    p.label("filter_c1")
    p.step(read=coef("C1"))
    long_product(p, "E_LOW", "E_HIGH")
    p.step(read=row("W1C"), drain=True)
    p.step(op=("ADD", "READ"), flow="UNLESS", cond="ORDER3", to="filter_w1c")
    p.step(read=temp("W2C"))
    p.step(op=("ADD", "READ"))
    p.label("filter_w1c")
    p.step(op=("SATURATE",))
    p.step(write=(temp("W1C"), "ACC"), flow="IF", cond="FLL", to="carrier_aiding")
    p.step(read=coef("C0"))
    long_product(p, "E_LOW", "E_HIGH")
    p.step(read=temp("W1C"), drain=True)
    p.step(op=("ADD", "READ"))
    p.step(op=("SATURATE",))
    p.label("carrier_aiding")
    p.step(read=temp("CA"))
    p.step(op=("ADD", "READ"))
    p.label("carrier_rate")
    p.step(write=(temp("CR"), "ACC_SAT"), flow="JUMP", to="code")
    p.label("code_only")
    p.step(read=temp("CA"))
    p.step(op=("LOAD", "READ"), flow="JUMP", to="carrier_rate")

    # frequency discriminator across the two halves of a pull-in period
    p.label("fll")
    for full, half, second in (("PPI", "PI1", "PI2"), ("PPQ", "PQ1", "PQ2"),
                               ("DPI", "DI1", "DI2"), ("DPQ", "DQ1", "DQ2")):
        p.step(read=job(full))
        p.step(read=job(half), op=("LOAD", "READ"))
        p.step(op=("SUBTRACT", "READ"))
        p.step(write=(temp(second), "ACC"))
    pullin = [job("PI1"), job("PQ1"), job("DI1"), job("DQ1"),
              temp("PI2"), temp("PQ2"), temp("DI2"), temp("DQ2")]
    p.step(read=pullin[0])
    for k, where in enumerate(pullin[1:]):
        p.step(read=where, sop="SPREAD_FIRST" if k == 0 else "SPREAD")
    p.step(sop="SPREAD")
    p.step(sop="SHIFT_PULLIN")
    pairs_dot = [(job("PI1"), temp("PI2"), "LOAD"), (job("PQ1"), temp("PQ2"), "ADD"),
                 (job("DI1"), temp("DI2"), "ADD"), (job("DQ1"), temp("DQ2"), "ADD")]
    pairs_cross = [(job("PI1"), temp("PQ2"), "LOAD"), (job("PQ1"), temp("PI2"), "SUBTRACT"),
                   (job("DI1"), temp("DQ2"), "ADD"), (job("DQ1"), temp("DI2"), "SUBTRACT")]
    for pairs in (pairs_dot, pairs_cross):
        p.step(read=pairs[0][0])
        for k, (first, second, tag) in enumerate(pairs):
            p.step(read=second, h="SHORT")
            if k + 1 < len(pairs):
                p.step(read=pairs[k + 1][0], mul=("SHORT", "H", tag))
            else:
                p.step(mul=("SHORT", "H", tag))
        if pairs is pairs_dot:
            p.step(cordic="FLIP", op=("ABSOLUTE",), drain=True)
            p.step(cordic="LOAD_X")
    p.step(cordic="Y_SIGN", op=("NEGATE_FLIPPED",), drain=True)
    p.step(cordic="ATAN", op=("LOAD", "Z_START"))
    p.step(flow="WAIT", cond="CORDIC_IDLE")
    p.step(e="ACC", flow="JUMP", to="filter_c1")

    # code discriminator: spread of the twelve sums, den, num, linear CORDIC
    p.label("code")
    sums = ["PEI", "PEQ", "PPI", "PPQ", "PLI", "PLQ", "DEI", "DEQ", "DPI", "DPQ", "DLI", "DLQ"]
    p.step(read=job(sums[0]))
    for k, name in enumerate(sums[1:]):
        p.step(read=job(name), sop="SPREAD_FIRST" if k == 0 else "SPREAD")
    p.step(sop="SPREAD")
    p.step(sop="SHIFT_CODE")
    p.step(read=job("PPI"))
    p.step(read=job("PPQ"), mul=("SHORT", "SHORT", "LOAD"))
    p.step(read=job("DPI"), mul=("SHORT", "SHORT", "ADD"))
    p.step(read=job("DPQ"), mul=("SHORT", "SHORT", "ADD"))
    p.step(mul=("SHORT", "SHORT", "ADD"))
    p.step(cordic="LOAD_X", drain=True)
    groups = [("PPI", "PEI", "PLI"), ("PPQ", "PEQ", "PLQ"), ("DPI", "DEI", "DLI"),
              ("DPQ", "DEQ", "DLQ")]
    p.step(read=job(groups[0][0]))
    for k, (prompt, early, late) in enumerate(groups):
        p.step(read=job(early), h="SHORT")
        p.step(read=job(late), mul=("SHORT", "H", "LOAD" if k == 0 else "ADD"))
        if k + 1 < len(groups):
            p.step(read=job(groups[k + 1][0]), mul=("SHORT", "H", "SUBTRACT"))
        else:
            p.step(mul=("SHORT", "H", "SUBTRACT"))
    p.step(cordic="LINEAR", op=("LOAD", "Z_START"), drain=True)
    p.step(flow="WAIT", cond="CORDIC_IDLE")
    p.step(e="ACC", flow="UNLESS", cond="CODE_ORDER2", to="code_first")
    p.step(read=row("CODE_COEF1"))
    long_product(p, "E_LOW", "E_HIGH")
    p.step(read=row("W1D"), drain=True)
    p.step(op=("ADD", "READ"))
    p.step(write=(temp("W1D"), "ACC_SAT"), flow="JUMP", to="code_k0")
    p.label("code_first")
    p.step(read=row("W1D"))
    p.step(op=("LOAD", "READ"))
    p.step(write=(temp("W1D"), "ACC"))
    p.label("code_k0")
    p.step(read=row("CODE_COEF0"))
    long_product(p, "E_LOW", "E_HIGH")
    p.step(read=temp("W1D"), drain=True)
    p.step(op=("ADD", "READ"))
    p.step(op=("SATURATE",))
    p.step(write=(temp("OUT_D"), "ACC"), flow="UNLESS", cond="AIDED", to="code_unaided")
    p.step(read=temp("CR"))
    long_product(p, "RATIO_LOW", "RATIO_HIGH")
    p.step(read=temp("CD"), drain=True)
    p.step(op=("ADD", "READ"), flow="JUMP", to="code_sum")
    p.label("code_unaided")
    p.step(read=temp("CD"))
    p.step(op=("LOAD", "READ"))
    p.label("code_sum")
    p.step(read=temp("OUT_D"), op=("ADD", "NOMINAL"))
    p.step(read=temp("CR"), op=("ADD", "READ"))
    # A coast job takes the code-only path but is no TRACK job, so it skips the lock test, the
    # moments and the lock row write, and the fallback's estimate and lock runs stay.
    p.step(write=(temp("CODE"), "ACC_CLAMP"), flow="UNLESS", cond="TRACK", to="commit")

    # phase lock test: (i^2 (4096 - T) - q^2 (4096 + T)) >= 0
    p.step(read=job("PPI"))
    p.step(read=row("LOCK_CONFIG"), h="SHORT", e="SHORT_LOW")
    p.step(mul=("IN_PHASE", "H", "LOAD"))
    p.step(read=job("PPQ"), drain=True)
    p.step(write=(temp("IN_PHASE"), "ACC"), h="SHORT", e="SHORT_HIGH")
    p.step(read=row("LOCK_CONFIG"))
    p.step(mul=("QUADRATURE", "H", "LOAD"))
    p.step(write=(temp("QUADRATURE"), "ACC"), drain=True)
    p.step(read=temp("IN_PHASE"))
    p.step(read=temp("QUADRATURE"), mul=("READ_HIGH", "E_LOW_SIGNED", "LOAD"))
    p.step(read=temp("IN_PHASE"), mul=("READ_HIGH", "E_HIGH", "SUBTRACT"))
    p.step(read=temp("QUADRATURE"), mul=("READ_LOW", "E_LOW_SIGNED", "LEFT_ADD"))
    p.step(mul=("READ_LOW", "E_HIGH", "SUBTRACT"))
    p.step(misc="HIT", drain=True)

    # moments of the prompt power
    p.step(read=row("CN0_CONFIG"))
    p.step(sop="SHIFT_CN0", h="COUNT", misc="TEST_CN0_OFF")
    p.step(read=job("PPI"), flow="IF", cond="TEST", to="restart")
    p.step(read=job("PPQ"), mul=("POWER", "POWER", "LOAD"))
    p.step(mul=("POWER", "POWER", "ADD"))
    p.step(e="ACC", drain=True)
    p.step(write=(temp("P"), "ACC"))
    p.step(read=row("S4_HIGH"))
    p.step(mul=("READ_HIGH", "UNITY", "LOAD"))
    p.step(read=temp("P"), mul=("READ_LOW", "UNITY", "LEFT_ADD"))
    p.step(mul=("READ_HIGH", "E_HIGH", "ADD"))
    p.step(read=row("S4_LOW"))
    p.step(mul=("READ_HIGH_UNSIGNED", "UNITY", "LEFT_ADD"))
    p.step(read=temp("P"))
    p.step(mul=("READ_HIGH", "E_LOW", "ADD"))
    p.step(mul=("READ_HIGH", "E_LOW", "ADD"))
    p.step(read=row("S4_LOW"))
    p.step(mul=("READ_LOW", "UNITY", "LEFT_ADD"))
    p.step(read=temp("P"))
    p.step(mul=("READ_LOW", "E_LOW", "ADD"))
    p.step(write=(row("S4_LOW"), "ACC"), drain=True)
    p.step(write=(row("S4_HIGH"), "ACC_HIGH"))
    p.step(read=row("S2"))
    p.step(op=("LOAD", "READ"))
    p.step(op=("ADD", "E"))
    p.step(write=(row("S2"), "ACC"), e="ACC", misc="COUNT_UP")
    p.step(flow="UNLESS", cond="TEST", to="lock")

    # estimate: -D = N S4 - 2 S2^2 in 16-bit digits, then sqrt and the two logarithms. The
    # square root's remainder is kept in the CORDIC's x, cleared here from a zero accumulator.
    p.step(read=row("S4_HIGH"), op=("LOAD", "ZERO"))
    p.step(mul=("READ_HIGH", "H", "LOAD"), cordic="LOAD_X")
    p.step(read=row("S2"), mul=("READ_LOW", "H", "LEFT_ADD"))
    p.step(mul=("READ_HIGH", "E_HIGH", "SUBTRACT"))
    p.step(mul=("READ_HIGH", "E_HIGH", "SUBTRACT"))
    p.step(read=row("S4_LOW"))
    p.step(mul=("READ_HIGH_UNSIGNED", "H", "LEFT_ADD"))
    p.step(read=row("S2"))
    for _ in range(4):
        p.step(mul=("READ_HIGH", "E_LOW", "SUBTRACT"))
    p.step(read=row("S4_LOW"))
    p.step(mul=("READ_LOW", "H", "LEFT_ADD"))
    p.step(read=row("S2"))
    p.step(mul=("READ_LOW", "E_LOW", "SUBTRACT"))
    p.step(mul=("READ_LOW", "E_LOW", "SUBTRACT"))
    p.step(flow="UNLESS", cond="ACC_NEGATIVE", to="estimate_zero", drain=True)
    p.step(op=("REVERSE", "ZERO"), e="ZERO", loop_set=True)
    p.label("root")
    p.step(op=("DOUBLE",), e="ROOT", misc="ROOT_STEP")
    p.step(op=("DOUBLE",), loop_step=True, flow="UNLESS", cond="LOOP_DONE", to="root")
    p.step(op=("LOAD", "E"))
    normalize(p, "log_root")
    p.step(h="ACC")
    p.step(read=row("S2"))
    p.step(op=("LOAD", "READ"))
    p.step(op=("SUBTRACT", "E"))
    p.step(misc="TEST_POSITIVE")
    p.step(flow="UNLESS", cond="TEST", to="estimate_max")
    normalize(p, "log_error")
    p.step(op=("REVERSE", "H"))
    p.step(h="ACC")
    p.step(mul=("SCALE", "H", "LOAD"))
    p.step(read=row("CN0_CONFIG"), drain=True)
    p.step(op=("SHIFT_ADD", "ZERO"))
    p.step(op=("HALVE",))
    p.step(op=("HALVE",))
    p.step(op=("ADD", "READ_HIGH"))
    p.step(op=("LIMIT",))
    p.step(misc="CN0_ACC", flow="JUMP", to="restart")
    p.label("estimate_zero")
    p.step(misc="CN0_ZERO", flow="JUMP", to="restart")
    p.label("estimate_max")
    p.step(misc="CN0_MAX")
    p.label("restart")
    p.step(misc="COUNT_CLEAR", op=("LOAD", "ZERO"))
    p.step(write=(row("S2"), "ACC"))
    p.step(write=(row("S4_LOW"), "ACC"))
    p.step(write=(row("S4_HIGH"), "ACC"))

    # lock runs
    p.label("lock")
    p.step(read=row("LOCK_CONFIG"))
    p.step(misc="LOCK_UPDATE")

    # The lock row and the new integrators are written together, or not at all when the
    # channel's generation has moved, then the rates go out. The commit waits while the
    # sequencer carries out a command of the channel, and the sequencer takes no command of
    # the channel from then on until the job ends.
    p.label("commit")
    p.step(misc="COMMIT", flow="WAIT", cond="COMMAND_CLEAR")
    p.step(flow="UNLESS", cond="TRACK", to="commit_carrier")
    p.step(write=(row("LOCK"), "LOCK"))
    p.label("commit_carrier")
    p.step(flow="IF", cond="CODE_ONLY", to="commit_code")
    p.step(read=temp("W1C"))
    p.step(op=("LOAD", "READ"))
    p.step(write=(row("W1C"), "ACC"), flow="UNLESS", cond="ORDER3", to="commit_code")
    p.step(read=temp("W2C"))
    p.step(op=("LOAD", "READ"))
    p.step(write=(row("W2C"), "ACC"))
    p.label("commit_code")
    p.step(flow="UNLESS", cond="CODE_ORDER2", to="rates")
    p.step(read=temp("W1D"))
    p.step(op=("LOAD", "READ"))
    p.step(write=(row("W1D"), "ACC"))
    p.label("rates")
    p.step(read=temp("CR"))
    p.step(read=temp("CODE"), e="READ")
    p.step(read=job("HEADER"), op=("LOAD", "READ_UNSIGNED"))
    p.step(misc="RATE_SEND", flow="WAIT", cond="SENT")
    p.step(misc="RESULT_SEND", flow="WAIT", cond="SENT")
    p.label("end")
    p.step(flow="END")

    # INIT: start integrators from the start rates, state rows cleared
    p.label("init")
    p.step(read=row("ACTIVE_CARRIER"))
    p.step(read=row("ACTIVE_CODE"), priority=True, op=("LOAD", "READ"))
    p.step(write=(temp("CA"), "ACC"), op=("LOAD", "READ"))
    p.step(write=(temp("CD"), "ACC"))
    p.step(read=job("INIT_CARRIER"))
    p.step(read=temp("CA"), op=("LOAD", "READ"))
    p.step(op=("SUBTRACT", "READ"))
    p.step(write=(row("W1C"), "ACC_SAT"))
    p.step(write=(row("W2C"), "ZERO"), flow="UNLESS", cond="AIDED", to="init_unaided")
    p.step(read=job("INIT_CARRIER"))
    long_product(p, "RATIO_LOW", "RATIO_HIGH")
    p.step(read=temp("CD"), drain=True)
    p.step(op=("ADD", "READ"), flow="JUMP", to="init_code")
    p.label("init_unaided")
    p.step(read=temp("CD"))
    p.step(op=("LOAD", "READ"))
    p.label("init_code")
    p.step(read=job("INIT_CODE"), op=("ADD", "NOMINAL"))
    p.step(op=("REVERSE", "READ_UNSIGNED"))
    p.step(write=(row("W1D"), "ACC_SAT"), misc="LOCK_INIT")
    p.step(write=(row("GP"), "ZERO"), misc="STARTED")
    p.step(write=(row("GN"), "ZERO"))
    p.step(write=(row("LOCK"), "ZERO"))
    p.label("clear_moments")
    p.step(write=(row("S2"), "ZERO"))
    p.step(write=(row("S4_LOW"), "ZERO"))
    p.step(write=(row("S4_HIGH"), "ZERO"))
    p.label("stop")
    p.step(write=(row("GENERATION"), "GENERATION"), flow="END")

    # RESUME: CUSUM, lock and moments cleared, integrators and the estimate kept
    p.label("resume")
    p.step(read=row("LOCK"))
    p.step(misc="LOCK_READ")
    p.step(misc="LOCK_RESUME")
    p.step(write=(row("GP"), "ZERO"))
    p.step(write=(row("GN"), "ZERO"))
    p.step(write=(row("LOCK"), "LOCK"), flow="JUMP", to="clear_moments")
    return p


def uses_acc(word):
    """Whether a step changes or reads the accumulator."""
    reads = (word["MEM"] == code("MEM", "WRITE") and
             word["WSRC"] in [code("WSRC", n) for n in ("ACC", "ACC_SAT", "ACC_HIGH", "GP",
                                                         "ACC_CLAMP")])
    reads |= word["ELOAD"] in (code("ELOAD", "ACC"), code("ELOAD", "ROOT"))
    reads |= word["HLOAD"] == code("HLOAD", "ACC")
    reads |= word["CORDIC"] != code("CORDIC", "NONE")
    reads |= word["MISC"] in [code("MISC", n) for n in
                              ("HIT", "TEST_POSITIVE", "TEST_DD_SMALL", "CN0_ACC", "ROOT_STEP",
                               "RATE_SEND", "RESULT_SEND")]
    reads |= (word["FLOW"] in (code("FLOW", "IF"), code("FLOW", "UNLESS")) and
              word["COND"] in (code("COND", "ACC_NEGATIVE"), code("COND", "ACC_TOP")))
    return reads or word["AOP"] != 0 or word["ADYN"] != 0


def check(p, words):
    """A step that uses the accumulator must not meet a product that leaves the multiplier."""
    flow_jump = code("FLOW", "JUMP")
    flow_end = code("FLOW", "END")
    predecessors = {k: set() for k in range(len(words))}
    for k, word in enumerate(words):
        if word["FLOW"] not in (flow_jump, flow_end) and k + 1 < len(words):
            predecessors[k + 1].add(k)
        if word["FLOW"] in (code("FLOW", "JUMP"), code("FLOW", "IF"), code("FLOW", "UNLESS")):
            predecessors[word["TARGET"]].add(k)
    for k, word in enumerate(words):
        if word["DRAIN"] and word["MUL"]:
            raise SystemExit("step %d issues a product while it drains" % k)
        if not uses_acc(word) or word["DRAIN"]:
            continue
        # a product lands three clocks after its issue
        near = set()
        edge = {k}
        for _ in range(3):
            edge = {j for i in edge if i == k or not words[i]["DRAIN"] for j in predecessors[i]}
            near |= edge
        near.discard(k)
        for j in near:
            if words[j]["MUL"]:
                raise SystemExit("step %d meets the product of step %d" % (k, j))


def main():
    folder = Path(sys.argv[1] if len(sys.argv) > 1 else ".")
    p = build()
    words = p.resolve()
    check(p, words)
    width = sum(w for _, w in FIELDS)
    assert len(words) <= 512

    header = ["// generated by dgn_loop_steps.py, do not edit",
              "`ifndef DGN_LOOP_STEPS_VH", "`define DGN_LOOP_STEPS_VH", "",
              "`define DGN_LOOP_STEP_W %d" % width, "`define DGN_LOOP_PC_W 9", ""]
    low = 0
    for name, bits in FIELDS:
        header.append("`define DGN_LOOP_%s %d:%d" % (name, low + bits - 1, low))
        low += bits
    header.append("")
    for field in ("FLOW", "COND", "MEM", "KIND", "WSRC", "ADYN", "MA", "MB", "MTAG", "CORDIC",
                  "ELOAD", "HLOAD", "SOP", "MISC"):
        bits = dict(FIELDS)[field]
        for k, name in enumerate(CODES[field]):
            header.append("`define DGN_LOOP_%s_%s %d'd%d" % (field, name, bits, k))
        header.append("")
    for k, name in enumerate(CODES["ASRC"][1:]):
        header.append("`define DGN_LOOP_ASRC_%s %d" % (name, k))
    header.append("")
    idle = 0
    low = 0
    for name, bits in FIELDS:
        idle |= words[0][name] << low
        low += bits
    header.append("`define DGN_LOOP_STEP_IDLE %d'h%x" % (width, idle))
    for name in ("idle", "loop", "init", "stop", "resume", "end"):
        header.append("`define DGN_LOOP_PC_%s 9'd%d" % (name.upper(), p.labels[name]))
    header += ["", "`endif", ""]
    (folder / "dgn_loop_steps.vh").write_text("\n".join(header))

    lines = ["// generated by dgn_loop_steps.py, do not edit",
             "`include \"dgn_loop_steps.vh\"", "",
             "module dgn_loop_steps (",
             "    input  wire [  `DGN_LOOP_PC_W-1:0] pc,",
             "    output reg  [`DGN_LOOP_STEP_W-1:0] step",
             ");", "", "  always @(*) begin", "    case (pc)"]
    for k, word in enumerate(words):
        value = 0
        low = 0
        for name, bits in FIELDS:
            assert 0 <= word[name] < (1 << bits), (k, name, word[name])
            value |= word[name] << low
            low += bits
        lines.append("      9'd%d: step = %d'h%x;" % (k, width, value))
    lines += ["      default: step = %d'h%x;" % (width, (code("FLOW", "END"))),
              "    endcase", "  end", "", "endmodule", ""]
    (folder / "dgn_loop_steps.v").write_text("\n".join(lines))
    print("%d steps of %d bits" % (len(words), width))


if __name__ == "__main__":
    main()
