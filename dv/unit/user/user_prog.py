#!/usr/bin/env python3
"""Writes rtl/user/ust_user_prog.v, the microprogram ROM of ust_user.

Run from the repository root: python3 dv/unit/user/user_prog.py
"""

import sys

# operations
OP_END, OP_CMUL, OP_CADD, OP_RSQ, OP_LOG, OP_STT, OP_STD = range(7)
OP_NAMES = ["OP_END", "OP_CMUL", "OP_CADD", "OP_RSQ", "OP_LOG", "OP_STT", "OP_STD"]

# register file map, shared with ust_user.v
R = {}
for a in range(4):
    for b in range(a + 1):
        R[(a, b)] = a * (a + 1) // 2 + b
G = [10, 11, 12, 13]


def X(a, s):
    return 14 + 2 * a + s


SIG, ALPHA, SQA, WSR, WSRP, THR, GUARDV, DIFF, THV = range(22, 31)
W22, W21, H22, IW22, C22, CC = range(31, 37)
Y = [37, 38, 39, 40]
SCH, HS, C11, RATE, LG, FA, FB, D0, D10, D11, RA = range(41, 52)
TEMPS = list(range(52, 61))
GUARDC, ONE, ZERO = 61, 62, 63

prog = []
temp_next = [0]


def tmp():
    reg = TEMPS[temp_next[0] % len(TEMPS)]
    temp_next[0] += 1
    return reg


def emit(op, dst=0, sa=0, sb=0, conj=0, neg=0, piv=0, d2=0, d1=0, slot=0, col=0, note=""):
    prog.append(dict(op=op, dst=dst, sa=sa, sb=sb, conj=conj, neg=neg, piv=piv, d2=d2, d1=d1,
                     slot=slot, col=col, note=note))


def cmul(dst, a, b, conj=0, d2=0, note=""):
    emit(OP_CMUL, dst, a, b, conj=conj, d2=d2, note=note)


def cadd(dst, a, b, neg=0, piv=0, d2=0, d1=0, note=""):
    emit(OP_CADD, dst, a, b, neg=neg, piv=piv, d2=d2, d1=d1, note=note)


def rsq(dst, a, d2=0, note=""):
    emit(OP_RSQ, dst, a, d2=d2, note=note)


def log(dst, a, d2=0, note=""):
    emit(OP_LOG, dst, a, d2=d2, note=note)


def stt(src, slot, col, d2=0, note=""):
    emit(OP_STT, 0, src, 0, d2=d2, slot=slot, col=col, note=note)


def std(lo, hi, slot, d2=0, note=""):
    emit(OP_STD, 0, lo, hi, d2=d2, slot=slot, note=note)


def end(note=""):
    emit(OP_END, note=note)


# end of iteration: guard and convergence operands
cmul(GUARDV, WSRP, GUARDC, note="guard level")
cadd(DIFF, WSR, WSRP, neg=1, note="rate gain")
cmul(THV, THR, WSRP, note="convergence level")
end()
user_pc = len(prog)

# weight root
t = tmp()
rsq(t, ALPHA, note="sqrt alpha")
cmul(SQA, ALPHA, t)

# cholesky of R', right-looking, pivots checked at their last update
cadd(R[(0, 0)], R[(0, 0)], ZERO, piv=1, note="cholesky")
for c in range(4):
    rsq(G[c], R[(c, c)])
    for i in range(c + 1, 4):
        cmul(R[(i, c)], R[(i, c)], G[c])
    for i in range(c + 1, 4):
        for j in range(c + 1, i + 1):
            t = tmp()
            cmul(t, R[(i, c)], R[(j, c)], conj=1)
            cadd(R[(i, j)], R[(i, j)], t, neg=1, piv=int(i == j == c + 1))

# z = L^-1 HV_own, both columns
for c in range(4):
    for s in range(2):
        cmul(X(c, s), X(c, s), G[c], d2=s, note="forward" if c == 0 and s == 0 else "")
    for i in range(c + 1, 4):
        for s in range(2):
            t = tmp()
            cmul(t, R[(i, c)], X(c, s), d2=s)
            cadd(X(i, s), X(i, s), t, neg=1, d2=s)

# W22 and W21, two streams only
terms = []
for a in range(4):
    t = tmp()
    cmul(t, X(a, 1), X(a, 1), conj=1, d2=1, note="weights" if a == 0 else "")
    cadd(W22, ONE if a == 0 else W22, t, d2=1)
    terms.append(tmp())
    cmul(terms[-1], X(a, 0), X(a, 1), conj=1, d2=1)
cadd(W21, terms[0], terms[1], d2=1)
cadd(W21, W21, terms[2], d2=1)
cadd(W21, W21, terms[3], d2=1)

# C factor, schur pivot without cancellation; with one stream y = z_1 and the pivot is W11
rsq(H22, W22, d2=1, note="c factor")
cmul(IW22, H22, H22, d2=1)
cmul(C22, W22, H22, d2=1)
cmul(CC, W21, IW22, d2=1)
for a in range(4):
    t = tmp()
    cmul(t, CC, X(a, 1), d2=1)
    cadd(Y[a], X(a, 0), t, neg=1, d2=1)
    cadd(Y[a], X(a, 0), ZERO, d1=1)
t = tmp()
cmul(t, CC, CC, conj=1, d2=1)
cadd(SCH, ONE, t, d2=1)
cadd(SCH, ONE, ZERO, d1=1)
for a in range(4):
    t = tmp()
    cmul(t, Y[a], Y[a], conj=1)
    cadd(SCH, SCH, t)
rsq(HS, SCH)
cmul(C11, SCH, HS)

# rate
log(RATE, SCH, note="rate")
log(LG, W22, d2=1)
cadd(RATE, RATE, LG, d2=1)
cmul(RA, ALPHA, RATE)
cadd(WSR, WSR, RA)

# D rows
cmul(D0, SQA, C11, note="d rows")
std(D0, ZERO, 0)
cmul(FB, SQA, H22, d2=1)
cmul(D10, FB, W21, d2=1)
cmul(D11, SQA, C22, d2=1)
std(D10, D11, 1, d2=1)
cmul(FA, SQA, HS)


# u = L^-H v for v = y and v = z_2, in place
def vreg(a, s):
    return Y[a] if s == 0 else X(a, 1)


for c in range(3, -1, -1):
    for s in range(2):
        cmul(vreg(c, s), vreg(c, s), G[c], d2=s, note="backward" if c == 3 and s == 0 else "")
    for i in range(c):
        for s in range(2):
            t = tmp()
            cmul(t, vreg(c, s), R[(c, i)], conj=1, d2=s)
            cadd(vreg(i, s), vreg(i, s), t, neg=1, d2=s)

# T rows
for s, scale in ((0, FA), (1, FB)):
    for q in range(4):
        t = tmp()
        cmul(t, scale, vreg(q, s), conj=1, d2=s, note="t rows" if q == 0 and s == 0 else "")
        stt(t, s, q, d2=s)
end()

# Reorder the user section by list scheduling. Every instruction issues once per user of
# a group (CONTEXTS slots) and a result is readable LAT + 2 cycles after its issue. Register
# dependencies of every kind are kept, so the order only changes where results cannot.
CONTEXTS = 4
LATENCY = {OP_CMUL: 9, OP_CADD: 6, OP_RSQ: 14, OP_LOG: 10, OP_STT: 1, OP_STD: 1}
CONSTANTS = {GUARDC, ONE, ZERO}


def reads(ins):
    regs = {ins["sa"]}
    if ins["op"] in (OP_CMUL, OP_CADD, OP_STD):
        regs.add(ins["sb"])
    return regs - CONSTANTS


def writes(ins):
    return {ins["dst"]} if ins["op"] in (OP_CMUL, OP_CADD, OP_RSQ, OP_LOG) else set()


def schedule(body):
    count = len(body)
    preds = [dict() for _ in range(count)]
    for j in range(count):
        for i in range(j):
            if writes(body[i]) & reads(body[j]) or writes(body[i]) & writes(body[j]):
                preds[j][i] = LATENCY[body[i]["op"]]
            elif reads(body[i]) & writes(body[j]):
                preds[j].setdefault(i, 1)
    succs = [[] for _ in range(count)]
    for j in range(count):
        for i in preds[j]:
            succs[i].append(j)
    depth = [0] * count
    for i in range(count - 1, -1, -1):
        depth[i] = LATENCY[body[i]["op"]] + max((depth[j] for j in succs[i]), default=0)
    issued = {}
    order = []
    time = 0
    while len(order) < count:
        ready = []
        earliest = None
        for j in range(count):
            if j in issued or any(i not in issued for i in preds[j]):
                continue
            at = max((issued[i] + lat for i, lat in preds[j].items()), default=0)
            if at <= time:
                ready.append(j)
            earliest = at if earliest is None else min(earliest, at)
        if not ready:
            time = earliest
            continue
        pick = max(ready, key=lambda j: (depth[j], -j))
        issued[pick] = time
        order.append(pick)
        time += CONTEXTS
    return [body[j] for j in order], time


body = prog[user_pc:-1]
notes = [ins["note"] for ins in body]
for ins in body:
    ins["note"] = ""
body, span = schedule(body)
body[0]["note"] = "user section, list scheduled"
prog[user_pc:-1] = body

PC_W = 8
assert len(prog) <= 1 << PC_W


def word(ins):
    fields = [OP_NAMES[ins["op"]]]
    flags = []
    for name, key in (("F_CONJ", "conj"), ("F_NEG", "neg"), ("F_PIV", "piv"), ("F_D2", "d2"),
                      ("F_D1", "d1")):
        if ins[key]:
            flags.append(name)
    flags.append("F_SLOT%d" % ins["slot"])
    fields.append(" | ".join(flags))
    fields.append("2'd%d" % ins["col"])
    fields.append("6'd%d" % ins["dst"])
    fields.append("6'd%d" % ins["sa"])
    fields.append("6'd%d" % ins["sb"])
    return "{" + ", ".join(fields) + "}"


out = []
out.append("// generated by dv/unit/user/user_prog.py, edit that script instead")
out.append("module ust_user_prog (")
out.append("    prog_pc,")
out.append("    prog_word,")
out.append("    prog_user_pc")
out.append(");")
out.append("")
out.append("  localparam PC_W = %d;" % PC_W)
out.append("  localparam WORD_W = 29;")
out.append("")
for i, name in enumerate(OP_NAMES):
    out.append("  localparam [2:0] %s = 3'd%d;" % (name, i))
out.append("  localparam [5:0] F_CONJ = 6'b100000;")
out.append("  localparam [5:0] F_NEG = 6'b010000;")
out.append("  localparam [5:0] F_PIV = 6'b001000;")
out.append("  localparam [5:0] F_D2 = 6'b000100;")
out.append("  localparam [5:0] F_D1 = 6'b000010;")
out.append("  localparam [5:0] F_SLOT0 = 6'b000000;")
out.append("  localparam [5:0] F_SLOT1 = 6'b000001;")
out.append("")
out.append("  input [PC_W-1:0] prog_pc;")
out.append("  output reg [WORD_W-1:0] prog_word;")
out.append("  output [PC_W-1:0] prog_user_pc;")
out.append("")
out.append("  assign prog_user_pc = %d'd%d;" % (PC_W, user_pc))
out.append("")
out.append("  always @(*) begin")
out.append("    case (prog_pc)")
for i, ins in enumerate(prog):
    if ins["note"]:
        out.append("      // %s" % ins["note"])
    out.append("      %d'd%d: prog_word = %s;" % (PC_W, i, word(ins)))
out.append("      default: prog_word = {OP_END, F_SLOT0, 2'd0, 6'd0, 6'd0, 6'd0};")
out.append("    endcase")
out.append("  end")
out.append("")
out.append("endmodule")

path = sys.argv[1] if len(sys.argv) > 1 else "rtl/user/ust_user_prog.v"
with open(path, "w") as f:
    f.write("\n".join(out) + "\n")
print("%d instructions, user section at %d, scheduled span %d cycles" % (len(prog), user_pc, span))
