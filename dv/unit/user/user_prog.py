#!/usr/bin/env python3
"""Writes rtl/user/ust_user_prog.v, the microprogram ROM of ust_user.

Run from the repository root: python3 dv/unit/user/user_prog.py [OUTPUT]
The schedule is built from the pipeline latencies of rtl/include/ust_fmt.vh, so the ROM is
regenerated whenever one of them changes.
"""

import os
import re
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
FMT = os.path.join(ROOT, "rtl", "include", "ust_fmt.vh")


def read_latencies(path):
    """The integer localparams of ust_fmt.vh, evaluated in file order."""
    values = {}
    pattern = re.compile(r"^\s*localparam\s+(UST_\w+)\s*=\s*([^;]+);")
    with open(path) as f:
        for line in f:
            match = pattern.match(line)
            if not match:
                continue
            name, expr = match.groups()
            expr = re.sub(r"\bUST_\w+\b", lambda m: str(values[m.group(0)]), expr)
            if re.fullmatch(r"[\d\s+*()-]+", expr):
                values[name] = eval(expr)
    return values


FMT_VALUES = read_latencies(FMT)

# operations
OP_END, OP_CMUL, OP_CADD, OP_RSQ, OP_LOG, OP_STT, OP_STD = range(7)
OP_NAMES = ["OP_END", "OP_CMUL", "OP_CADD", "OP_RSQ", "OP_LOG", "OP_STT", "OP_STD"]

# a result is readable one cycle after it leaves its unit, for the operand stage, because the
# core forwards it in the cycle it is written back
UNIT_LATENCY = {OP_CMUL: FMT_VALUES["UST_CMUL_LAT"], OP_CADD: FMT_VALUES["UST_ADD_LAT"],
                OP_RSQ: FMT_VALUES["UST_RSQRT_LAT"], OP_LOG: FMT_VALUES["UST_LOG2_LAT"]}
LATENCY = {op: lat + 1 for op, lat in UNIT_LATENCY.items()}
LATENCY.update({OP_STT: 1, OP_STD: 1})

# register file map, shared with ust_user_core.v
R = {}
for a in range(4):
    for b in range(a + 1):
        R[(a, b)] = a * (a + 1) // 2 + b
G = [10, 11, 12, 13]


def X(a, s):
    return 14 + 2 * a + s


SIG, ALPHA, SQA = 22, 23, 24
WSR, WSRP, THR, GUARDV, LIM, THV, WSRB = range(25, 32)
W22, W21, H22, IW22, C22, CC = range(32, 38)
Y = [38, 39, 40, 41]
SCH, HS, C11, RATE, LG, FA, FB, D0, D10, D11, RA = range(42, 53)
TEMPS = list(range(53, 61))
GUARDC, ONE, ZERO = 61, 62, 63
# the odd-layer sums of R', which the core loads into registers written before they are read
ODD = [38, 39, 40, 41, 42, 43, 44, 45, 49, 52]
# one-stream users reuse registers that only two-stream users need
S012, Q3, NUM, HSN, SP3, HSW, SQW = IW22, C22, CC, FB, D10, LG, C11
SHARED = set(range(WSR, WSRB + 1))

prog = []

# Temporaries are named as virtual registers while the program is written and scheduled, and
# mapped onto the eight temporary registers once their order is fixed.
VIRTUAL = 100
temp_next = [VIRTUAL]


def tmp():
    temp_next[0] += 1
    return temp_next[0] - 1


def emit(op, dst=0, sa=0, sb=0, conj=0, neg=0, piv=0, d2=0, d1=0, slot=0, col=0, note=""):
    prog.append(dict(op=op, dst=dst, sa=sa, sb=sb, conj=conj, neg=neg, piv=piv, d2=d2, d1=d1,
                     slot=slot, col=col, note=note))


def cmul(dst, a, b, conj=0, d2=0, d1=0, note=""):
    emit(OP_CMUL, dst, a, b, conj=conj, d2=d2, d1=d1, note=note)


def cadd(dst, a, b, neg=0, piv=0, d2=0, d1=0, check=0, note=""):
    """check sets column 1, which makes the core flag a saturated sum as NUMERIC."""
    emit(OP_CADD, dst, a, b, neg=neg, piv=piv, d2=d2, d1=d1, col=check, note=note)


def rsq(dst, a, d2=0, d1=0, note=""):
    emit(OP_RSQ, dst, a, d2=d2, d1=d1, note=note)


def log(dst, a, d2=0, d1=0, note=""):
    emit(OP_LOG, dst, a, d2=d2, d1=d1, note=note)


def stt(src, slot, col, d2=0, d1=0, note=""):
    emit(OP_STT, 0, src, 0, d2=d2, d1=d1, slot=slot, col=col, note=note)


def std(lo, hi, slot, d2=0, note=""):
    emit(OP_STD, 0, lo, hi, d2=d2, slot=slot, note=note)


def end(note=""):
    emit(OP_END, note=note)


# end of iteration: the second core's sum
cadd(WSR, WSR, WSRB, note="both cores")
end()

# start of iteration: the guard level and the convergence limit, ready before the sum is
begin_pc = len(prog)
cmul(GUARDV, WSRP, GUARDC, note="guard level")
cmul(THV, THR, WSRP)
cadd(LIM, WSRP, THV, note="convergence limit")
end()
user_pc = len(prog)

def user_section(lone):
    """Appends the user section to prog, in the form for a lone single-stream user or for a
    group."""
    # R' from its even-layer and odd-layer sums
    for pair in range(10):
        cadd(pair, pair, ODD[pair])

    # root of the weight, which the core loads into SQA with its exponent taken to 125 or 126
    t = tmp()
    rsq(t, SQA, note="sqrt alpha")
    cmul(SQA, SQA, t)

    # cholesky of R', right-looking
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
        if c == 3 and lone:
            cmul(Q3, X(3, 0), X(3, 0), conj=1, d1=1)
        for s in range(2):
            cmul(X(c, s), X(c, s), G[c], d2=s)
        for i in range(c + 1, 4):
            for s in range(2):
                t = tmp()
                cmul(t, R[(i, c)], X(c, s), d2=s)
                cadd(X(i, s), X(i, s), t, neg=1, d2=s)

    # W22 and W21, two streams only
    terms = []
    for a in range(4):
        t = tmp()
        cmul(t, X(a, 1), X(a, 1), conj=1, d2=1)
        cadd(W22, ONE if a == 0 else W22, t, d2=1)
        terms.append(tmp())
        cmul(terms[-1], X(a, 0), X(a, 1), conj=1, d2=1)
    cadd(W21, terms[0], terms[1], d2=1)
    cadd(W21, W21, terms[2], d2=1)
    cadd(W21, W21, terms[3], d2=1)

    # C factor, schur pivot without cancellation; with one stream y = z_1 is read in place
    # c = W21 / W22 as (W21 h22) h22, because 1 / W22 can flush where c is in range
    rsq(H22, W22, d2=1)
    cmul(IW22, W21, H22, d2=1)
    cmul(C22, W22, H22, d2=1)
    cmul(CC, IW22, H22, d2=1)
    for a in range(4):
        t = tmp()
        cmul(t, CC, X(a, 1), d2=1)
        cadd(Y[a], X(a, 0), t, neg=1, d2=1)
    t = tmp()
    cmul(t, CC, CC, conj=1, d2=1)
    cadd(SCH, ONE, t, d2=1)
    for a in range(4):
        t = tmp()
        cmul(t, Y[a], Y[a], conj=1, d2=1)
        cadd(SCH, SCH, t, d2=1)
    if not lone:
        for a in range(4):
            t = tmp()
            cmul(t, X(a, 0), X(a, 0), conj=1, d1=1)
            cadd(SCH, ONE if a == 0 else SCH, t, d1=1)
        rsq(HS, SCH)
    else:
        rsq(HS, SCH, d2=1)

    # With one stream W = 1 + |z|^2 = NUM / p_3, where NUM = p_3 (1 + |z_0|^2 + |z_1|^2 + |z_2|^2)
    # + |x_3|^2 and x_3 is row 3 before its pivot scaling. NUM does not wait for the last rsqrt,
    # so 1/sqrt(W) = rsqrt(NUM) p_3 g_3 is ready one rsqrt earlier than rsqrt(W) would be, and
    # the T entries take it times sqrt(alpha), as the group form takes sqrt(alpha / W) whole,
    # because sqrt(alpha) times a leading row of u can pass the range where T does not. A lone
    # user takes this form, a group the shorter one above.
    # W itself is summed as (1 + |z_0|^2 + |z_1|^2 + |z_2|^2) + |z_3|^2, and D as
    # sqrt(alpha) W rsqrt(W), because NUM g_3^2 and the scale above come to 1 for Z = 0 only
    # within the rounding of rsqrt(p_3), and r and D must then be exact. |z_3|^2 is taken from
    # z_3 itself rather than as |x_3|^2 g_3^2, because g_3^2 flushes where p_3 passes 2^126.
    # NUM can saturate while W and T are in range, when p_3 and W are both large. Its sum is then
    # flagged as NUMERIC, because T is lost.
    if lone:
        for a in range(3):
            t = tmp()
            cmul(t, X(a, 0), X(a, 0), conj=1, d1=1)
            cadd(S012, ONE if a == 0 else S012, t, d1=1)
        t = tmp()
        cmul(t, R[(3, 3)], S012, d1=1)
        cadd(NUM, t, Q3, d1=1, check=1)
        rsq(HSN, NUM, d1=1)
        cmul(SP3, R[(3, 3)], G[3], d1=1)
        cmul(SP3, SQA, SP3, d1=1)
        cmul(HS, HSN, SP3, d1=1)
        t = tmp()
        cmul(t, X(3, 0), X(3, 0), conj=1, d1=1)
        cadd(SCH, S012, t, d1=1)
        rsq(HSW, SCH, d1=1)
        cmul(SQW, SQA, SCH, d1=1)
    else:
        cmul(C11, SCH, HS)

    # rate
    log(RATE, SCH)
    log(LG, W22, d2=1)
    cadd(RATE, RATE, LG, d2=1)
    cmul(RA, ALPHA, RATE)

    # D rows
    if lone:
        cmul(D0, SQW, HSW, d1=1)
    else:
        cmul(D0, SQA, C11)
    std(D0, ZERO, 0)
    cmul(FB, SQA, H22, d2=1)
    cmul(D10, FB, W21, d2=1)
    cmul(D11, SQA, C22, d2=1)
    std(D10, D11, 1, d2=1)
    cmul(FA, SQA, HS, d2=lone)


    # two streams: u = L^-H v for v = y and v = z_2, into Y and in place
    def vreg(a, s):
        return Y[a] if s == 0 else X(a, 1)


    for c in range(3, -1, -1):
        for s in range(2):
            cmul(vreg(c, s), vreg(c, s), G[c], d2=1)
        for i in range(c):
            for s in range(2):
                t = tmp()
                cmul(t, vreg(c, s), R[(c, i)], conj=1, d2=1)
                cadd(vreg(i, s), vreg(i, s), t, neg=1, d2=1)

    for s, scale in ((0, FA), (1, FB)):
        for q in range(4):
            t = tmp()
            cmul(t, scale, vreg(q, s), conj=1, d2=1)
            stt(t, s, q, d2=1)

    # One stream: u = L^-H z with the last pivot split off, so that little waits on it. Over the
    # leading three rows a = L'^-H z' and bb = L'^-T l_3, where l_3 holds L[3, 0..2]. Then
    # u_3 = g_3 z_3 and u_i = a_i - conj(bb_i) u_3. Both short solves use m_ki = g_i L[k, i], which
    # takes the pivot scaling off their chains. The registers of the second stream are free in
    # these users.
    BB = [X(0, 1), X(1, 1), X(2, 1)]
    M = {(1, 0): W22, (2, 0): W21, (2, 1): H22}
    for (k, i), reg in M.items():
        cmul(reg, R[(k, i)], G[i], d1=1)
    for i in range(3):
        cmul(BB[i], R[(3, i)], G[i], d1=1)
        cmul(Y[i], X(i, 0), G[i], d1=1)
    for k, i in ((2, 1), (2, 0), (1, 0)):
        t = tmp()
        cmul(t, M[(k, i)], BB[k], d1=1)
        cadd(BB[i], BB[i], t, neg=1, d1=1)
        t = tmp()
        cmul(t, Y[k], M[(k, i)], conj=1, d1=1)
        cadd(Y[i], Y[i], t, neg=1, d1=1)
    if not lone:
        cmul(Y[3], X(3, 0), G[3], d1=1)
        for q in range(3):
            t = tmp()
            cmul(t, Y[3], BB[q], conj=1, d1=1)
            cadd(Y[q], Y[q], t, neg=1, d1=1)
        for q in range(4):
            t = tmp()
            cmul(t, FA, Y[q], conj=1, d1=1)
            stt(t, 0, q, d1=1)
        return

    # T = sqrt(alpha / W) conj(u). For the leading rows u_q = a_q - conj(bb_q) u_3, and
    # u_3 / sqrt(W) = rsqrt(NUM) z_3, so neither term waits on the other's last rsqrt.
    SCALED_U3 = X(3, 1)
    cmul(SCALED_U3, HSN, X(3, 0), d1=1)
    for q in range(4):
        if q < 3:
            first = tmp()
            cmul(first, HS, Y[q], conj=1, d1=1)
            cross = tmp()
            cmul(cross, SQA, BB[q], d1=1)
            second = tmp()
            cmul(second, cross, SCALED_U3, conj=1, d1=1)
            entry = tmp()
            cadd(entry, first, second, neg=1, d1=1)
        else:
            entry = tmp()
            cmul(entry, SQA, SCALED_U3, conj=1, d1=1)
        stt(entry, 0, q, d1=1)


# the weighted rate goes into the core's running sum last, because every user of a group
# waits on that shared register in turn
tail = dict(op=OP_CADD, dst=WSR, sa=WSR, sb=RA, conj=0, neg=0, piv=0, d2=0, d1=0, slot=0,
            col=0, note="")

# Reorder the user section by list scheduling, twice. Every instruction issues once per user of
# a group, and one that only some users run costs nothing in a group without them. The first
# order is chosen for two single-stream users, the group that each HV pass delivers, and full
# groups of four lose little by it. The second is chosen for a single-stream user alone, which
# is how the last two users of an iteration run, one on each core, after the last HV pass. A
# core starts a group of one user on the second order and any other group on the first.
# Register dependencies of every kind are kept, so the order only changes where results cannot.
CONSTANTS = {GUARDC, ONE, ZERO}


def reads(ins):
    regs = {ins["sa"]}
    if ins["op"] in (OP_CMUL, OP_CADD, OP_STD):
        regs.add(ins["sb"])
    return regs - CONSTANTS


def writes(ins):
    return {ins["dst"]} if ins["op"] in (OP_CMUL, OP_CADD, OP_RSQ, OP_LOG) else set()


def exclusive(first, second):
    """True when no user runs both instructions, so their registers are never the same."""
    return (first["d1"] and second["d2"]) or (first["d2"] and second["d1"])


def runs(ins, streams):
    return not (ins["d2"] and streams == 1) and not (ins["d1"] and streams == 2)


def virtual(reg):
    return reg >= VIRTUAL


def schedule(body, contexts, single):
    """List schedule for groups of contexts users, with at most len(TEMPS) temporaries live. The
    last instruction of body stays last."""
    count = len(body)
    preds = [dict() for _ in range(count)]
    for j in range(count):
        for i in range(j):
            if exclusive(body[i], body[j]):
                continue
            # for a single-stream order, an instruction that such users skip only orders others
            timed = not single or runs(body[i], 1)
            if writes(body[i]) & reads(body[j]) or writes(body[i]) & writes(body[j]):
                preds[j][i] = LATENCY[body[i]["op"]] if timed else 0
            elif reads(body[i]) & writes(body[j]):
                preds[j].setdefault(i, 1 if timed else 0)
    # the last instruction stays last, and its chain counts in the priorities
    for i in range(count - 1):
        preds[count - 1].setdefault(i, 1)
    succs = [[] for _ in range(count)]
    for j in range(count):
        for i in preds[j]:
            succs[i].append(j)
    depth = [0] * count
    for i in range(count - 1, -1, -1):
        depth[i] = LATENCY[body[i]["op"]] + max((depth[j] for j in succs[i]), default=0)
    readers = {}
    for j, ins in enumerate(body):
        for reg in reads(ins):
            if virtual(reg):
                readers.setdefault(reg, set()).add(j)
    live = set()
    stalled = 0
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

        def fits(j):
            freed = {reg for reg in reads(body[j]) & live if readers[reg] <= set(issued) | {j}}
            added = {reg for reg in writes(body[j]) if virtual(reg)}
            return len(live - freed) + len(added) <= len(TEMPS)

        allowed = [j for j in ready if fits(j)]
        if not allowed:
            stalled += 1
            assert stalled < 1000, "no order keeps the temporaries within their registers"
            time += 1
            continue
        stalled = 0
        pick = max(allowed, key=lambda j: (depth[j], -j))
        issued[pick] = time
        order.append(pick)
        live |= {reg for reg in writes(body[pick]) if virtual(reg)}
        live -= {reg for reg in live if readers[reg] <= set(issued)}
        if runs(body[pick], 1):
            time += contexts
    return [dict(body[j]) for j in order]


def allocate(section):
    """Map the virtual temporaries of a scheduled section onto TEMPS, in program order."""
    last_read = {}
    for index, ins in enumerate(section):
        for reg in reads(ins):
            if virtual(reg):
                last_read[reg] = index
    free = list(TEMPS)
    mapped = {}
    for index, ins in enumerate(section):
        sources = [key for key in ("sa", "sb") if virtual(ins[key])]
        for key in sources:
            ins[key] = mapped[ins[key]] if ins[key] in mapped else ins[key]
        for reg, last in list(last_read.items()):
            if last == index:
                free.append(mapped[reg])
                free.sort()
                del last_read[reg]
        if virtual(ins["dst"]) and ins["op"] in (OP_CMUL, OP_CADD, OP_RSQ, OP_LOG):
            assert free, "temporaries exceed their registers"
            mapped[ins["dst"]] = free.pop(0)
            ins["dst"] = mapped[ins["dst"]]
    for ins in section:
        for key in ("dst", "sa", "sb"):
            assert not virtual(ins[key]), ins
    return section


def group_cycles(section, users, streams):
    """Cycles the in-order core spends on section for a group of users with d_k = streams."""
    ready = {}
    time = 0
    last = 0
    for ins in section:
        if not runs(ins, streams):
            continue
        for user in range(users):
            key = lambda reg: reg if reg in SHARED else (user, reg)
            at = max([time] + [ready.get(key(r), 0) for r in reads(ins) | writes(ins)])
            time = at + 1
            for reg in writes(ins):
                ready[key(reg)] = at + LATENCY[ins["op"]]
                last = max(last, ready[key(reg)])
    return max(time, last)


def written(lone):
    user_section(lone)
    body = prog[user_pc:]
    del prog[user_pc:]
    # a lone user with two streams runs the group order, so its instructions are left out here
    if lone:
        body = [ins for ins in body if not ins["d2"]]
    return body + [tail]


end_word = dict(op=OP_END, dst=0, sa=0, sb=0, conj=0, neg=0, piv=0, d2=0, d1=0, slot=0, col=0,
                note="")
group_section = allocate(schedule(written(False), 2, False))
solo_section = allocate(schedule(written(True), 1, True))
group_section[0]["note"] = "user section for groups, list scheduled"
solo_section[0]["note"] = "user section for a lone single-stream user, list scheduled"
solo_pc = user_pc + len(group_section) + 1
prog[user_pc:] = group_section + [dict(end_word)] + solo_section + [dict(end_word)]

PC_W = 9
assert len(prog) <= 1 << PC_W


def odd_sums_kept(section, streams):
    """True when each odd-layer sum is read by its combining add before anything writes it."""
    combined = set()
    for ins in section:
        if not runs(ins, streams):
            continue
        if ins["op"] == OP_CADD and ins["sb"] in ODD and ins["dst"] == ODD.index(ins["sb"]):
            combined.add(ins["sb"])
        elif writes(ins) & (set(ODD) - combined) or reads(ins) & (set(ODD) - combined):
            return False
    return combined == set(ODD)


assert all(odd_sums_kept(group_section, streams) for streams in (1, 2))
assert odd_sums_kept(solo_section, 1)


def next_pc(pc, streams):
    """The next instruction that a group of users with d_k = streams runs."""
    nxt = pc + 1
    while prog[nxt]["op"] != OP_END and not runs(prog[nxt], streams):
        nxt += 1
    return nxt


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
out.append("    prog_next_d1,")
out.append("    prog_next_d2,")
out.append("    prog_begin_pc,")
out.append("    prog_user_pc,")
out.append("    prog_solo_pc")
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
out.append("  output reg [PC_W-1:0] prog_next_d1;")
out.append("  output reg [PC_W-1:0] prog_next_d2;")
out.append("  output [PC_W-1:0] prog_begin_pc;")
out.append("  output [PC_W-1:0] prog_user_pc;")
out.append("  output [PC_W-1:0] prog_solo_pc;")
out.append("")
out.append("  assign prog_begin_pc = %d'd%d;" % (PC_W, begin_pc))
out.append("  assign prog_user_pc = %d'd%d;" % (PC_W, user_pc))
out.append("  assign prog_solo_pc = %d'd%d;" % (PC_W, solo_pc))
out.append("")
out.append("  // the next instruction of a group whose users all have one stream, or all two")
out.append("  always @(*) begin")
out.append("    case (prog_pc)")
for i, ins in enumerate(prog):
    if ins["op"] == OP_END:
        continue
    n1, n2 = next_pc(i, 1), next_pc(i, 2)
    out.append("      %d'd%d: {prog_next_d1, prog_next_d2} = {%d'd%d, %d'd%d};"
               % (PC_W, i, PC_W, n1, PC_W, n2))
out.append("      default: {prog_next_d1, prog_next_d2} = {prog_pc + 1'b1, prog_pc + 1'b1};")
out.append("    endcase")
out.append("  end")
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

if __name__ == "__main__":
    path = sys.argv[1] if len(sys.argv) > 1 else os.path.join(ROOT, "rtl", "user",
                                                              "ust_user_prog.v")
    with open(path, "w") as f:
        f.write("\n".join(out) + "\n")
    lat = ", ".join("%s %d" % (OP_NAMES[op][3:].lower(), UNIT_LATENCY[op]) for op in UNIT_LATENCY)
    print("%d instructions, user sections at %d and %d, latencies %s" % (len(prog), user_pc,
                                                                         solo_pc, lat))
    for users in (1, 2, 4):
        single = solo_section if users == 1 else group_section
        print("group of %d: %d cycles with d_k = 1, %d with d_k = 2" % (
            users, group_cycles(single, users, 1), group_cycles(group_section, users, 2)))
