#!/usr/bin/env python3
"""Assemble the solver window and table programs into rtl/sco_solver_ucode_pkg.sv.

The programs are written below with one Python call per micro-instruction. The
script also walks each program with the issue rules of the sequencer to find
its worst-case length, by interleave factor for the window program and by
resolution for the table program.
"""

import argparse
import pathlib

WORD_W = 72
ARRAY_LEN = 16
SCRATCH_DEPTH = 512
SCALAR_BASE = 432
TABLE_BASE = 384
BUILDS_M = (4, 8, 16)
BUILDS_N = (10, 12, 14)
CHUNK_CYCLES = 512
LANE_RAMS_MAX = 8
SEL_ENSEMBLE = 8

# pipeline rules, in cycles after the issue cycle
ALU_LATENCY = 2
MUL_LATENCY = 3
DONE_LATENCY = 5
FLAG_LATENCY = 3


def div_steps(width):
    return (width + 1) // 2


def sqrt_steps(width):
    return (width + 3) // 4


class Operand:
    def __init__(self, addr, idx=False, off=0, name="", field="WORD"):
        self.addr = addr
        self.idx = idx
        self.off = off % ARRAY_LEN
        self.name = name
        self.field = field

    # 32-bit halves of a histogram word
    @property
    def lo(self):
        return Operand(self.addr, self.idx, self.off, self.name, "LOW")

    @property
    def hi(self):
        return Operand(self.addr, self.idx, self.off, self.name, "HIGH")

    @property
    def los(self):
        return Operand(self.addr, self.idx, self.off, self.name, "LOWS")

    def text(self):
        if not self.idx:
            suffix = {"WORD": "", "LOW": ".lo", "HIGH": ".hi", "LOWS": ".los"}[self.field]
            return self.name + suffix
        off = self.off - ARRAY_LEN if self.off > ARRAY_LEN // 2 else self.off
        return "%s[s%+d]" % (self.name, off) if off else "%s[s]" % self.name


class Source:
    def __init__(self, kind, value=None):
        self.kind = kind
        self.value = value


ACC = Source("ACC")
DIVQ = Source("DIV")
SQRTQ = Source("SQRT")


def K(value):
    return Source("CONST", value)


def HW(name):
    return Source("HW", name)


def MACC(index):
    return Source("MACC", index)


class Program:
    def __init__(self):
        self.code = []
        self.consts = [0]
        self.arrays = {}
        self.free_bases = []
        self.next_base = 0
        self.scalars = {}
        self.table_scalars = {}
        self.loop_start = None
        self.table_pc = None

    # storage
    def vec(self, name, off=0):
        if name not in self.arrays:
            if self.free_bases:
                self.arrays[name] = self.free_bases.pop(0)
            else:
                self.arrays[name] = self.next_base
                self.next_base += ARRAY_LEN
            assert self.arrays[name] + ARRAY_LEN <= TABLE_BASE, "scratch arrays exhausted"
        return Operand(self.arrays[name], True, off, name)

    def release(self, *names):
        for name in names:
            self.free_bases.append(self.arrays.pop(name))

    def sca(self, name):
        if name not in self.scalars:
            self.scalars[name] = SCALAR_BASE + len(self.scalars)
            assert self.scalars[name] < SCRATCH_DEPTH, "scratch scalars exhausted"
        return Operand(self.scalars[name], name=name)

    def tsca(self, name):
        if name not in self.table_scalars:
            self.table_scalars[name] = TABLE_BASE + len(self.table_scalars)
            assert self.table_scalars[name] < SCALAR_BASE, "table scalars exhausted"
        return Operand(self.table_scalars[name], name=name)

    def const_index(self, value):
        if value not in self.consts:
            self.consts.append(value)
        assert len(self.consts) <= 32
        return self.consts.index(value)

    # instructions
    def op(self, op, d=None, a=None, b=None, pred="ALL", poff=None, rot=False,
           guard="NONE", double=False, k=(0, "ZERO"), cond="GT", absolute=False,
           kinds=(), to_cf=False, cf_and=False, width=0, snap="FULL", stat="SUM", hw="COUNT_I",
           sel=0, lmode="SLOTS", yield_point=False):
        word = dict(op=op, d=d, asrc="RAM", a=None, bsrc="RAM", b=None, konst=0, hw=hw,
                    pred=pred, rot=rot, guard=guard, loop_end=False, double=double,
                    kimm=k[0], kbase=k[1], cond=cond, absolute=absolute, kinds=kinds,
                    to_cf=to_cf, cf_and=cf_and, width=width, snap=snap, stat=stat,
                    sel=sel, lmode=lmode, yield_point=yield_point)
        if isinstance(a, Source):
            word["asrc"] = a.kind
            if a.kind == "CONST":
                word["konst"] = self.const_index(a.value)
        else:
            word["a"] = a
        if isinstance(b, Source):
            word["bsrc"] = b.kind
            if b.kind == "CONST":
                assert word["asrc"] != "CONST" or a.value == b.value
                word["konst"] = self.const_index(b.value)
            if b.kind == "HW":
                word["hw"] = b.value
            if b.kind == "MACC":
                word["sel"] = b.value
        else:
            word["b"] = b
        if poff is None:
            poff = 0
            for operand in (a, b, d):
                if isinstance(operand, Operand) and operand.idx:
                    poff = operand.off
                    break
        word["poff"] = poff % ARRAY_LEN
        self.code.append(word)
        return word

    def loop(self, lmode="SLOTS"):
        self.op("LOOP", lmode=lmode)
        self.loop_start = len(self.code)

    def end_loop(self):
        assert self.loop_start is not None and self.loop_start < len(self.code)
        self.code[-1]["loop_end"] = True
        self.loop_start = None

    # common shapes
    def vsum(self, dst, src, pred, guard="NONE"):
        self.op("ACCSET", a=K(0), guard=guard)
        self.loop()
        self.op("ACCADD", a=src, pred=pred, guard=guard)
        self.end_loop()
        self.op("MOV", d=dst, b=ACC, guard=guard)

    # nratio(src, J) in four steps, so that other work can hide the divide
    def nratio_prepare(self, tag, src, pred, kind, guard):
        total = self.sca(tag + "_t")
        shift = self.sca(tag + "_e")
        scaled = self.sca(tag + "_ts")
        self.vsum(total, src, pred, guard)
        self.op("CMP", a=total, b=K(0), cond="LE", kinds=(kind,))
        self.op("BITLEN", d=shift, a=total, guard=guard)
        self.op("SUB", d=shift, a=shift, b=K(32), guard=guard)
        self.op("MAX", d=shift, a=shift, b=K(0), guard=guard)
        self.op("SHF", d=scaled, a=total, b=shift, k=(0, "NEG_B"), guard=guard)
        self.loop()
        self.op("SHF", d=self.vec(tag + "_x"), a=src, b=shift, k=(0, "NEG_B"), pred=pred,
                guard=guard)
        self.end_loop()

    def nratio_divide(self, tag, guard):
        self.op("DIV", a=K(1 << 56), b=self.sca(tag + "_ts"), width=58, guard=guard)

    def nratio_take(self, tag, guard):
        self.op("MOV", d=self.sca(tag + "_q"), b=DIVQ, guard=guard)

    def nratio_scale(self, tag, dst, pred, count_hw, guard):
        recip = self.sca(tag + "_q")
        work = self.vec(tag + "_x")
        self.op("MUL", d=recip, a=recip, b=HW(count_hw), guard=guard)
        self.loop()
        self.op("MUL", d=work, a=recip, b=work, pred=pred, guard=guard)
        self.end_loop()
        self.loop()
        self.op("SHR", d=dst, a=work, k=(-36, "ZERO"), pred=pred, guard=guard)
        self.end_loop()


def view(prog, name, fetch):
    """Slot quantities of one view, its offsets, powers and skew energies."""
    v = prog.vec
    s = prog.sca
    m, t1, t2 = v(name + "_m"), v(name + "_t1"), v(name + "_t2")
    var, energy = v(name + "_v"), v(name + "_e")
    total_sum, square, diff, double = fetch

    prog.loop()
    prog.op("SHR", d=m, a=total_sum, k=(-2, "NEG_LG"), double=double)
    prog.end_loop()
    mean = s(name + "_mi")
    prog.vsum(mean, m, "I")
    prog.op("DIV", a=mean, b=HW("COUNT_I"), width=30)
    prog.loop()
    prog.op("MUL", d=t1, a=m, b=m)
    prog.op("SUB", d=t2, a=m, b=v(name + "_m", -1))
    prog.end_loop()
    prog.loop()
    prog.op("SUBMAX", d=var, a=square, b=t1, double=double)
    prog.op("MUL", d=t2, a=t2, b=t2)
    prog.end_loop()
    prog.loop()
    prog.op("SUBMAX", d=energy, a=diff, b=t2, double=double)
    prog.end_loop()

    # offsets
    prog.op("MOV", d=mean, b=DIVQ)
    offset = v(name + "_o")
    prog.loop()
    prog.op("SUB", d=offset, a=m, b=mean, pred="I")
    prog.end_loop()
    return m, var, energy, offset


def relative(prog, name, var, energy, lam2):
    """Relative powers and skew energies of one view."""
    v = prog.vec
    power = v(name + "_u")
    ratio = v(name + "_eps")
    excess = v(name + "_ep")
    tag_u, tag_e = name + "u", name + "e"
    prog.nratio_prepare(tag_u, var, "I", "GAIN", "GAIN")
    prog.nratio_divide(tag_u, "GAIN")
    prog.loop()
    prog.op("SUB", d=excess, a=energy, b=lam2, pred="P1", guard="SKEW")
    prog.end_loop()
    prog.loop()
    prog.op("CMP", a=excess, b=K(0), cond="LE", kinds=("SKEW",), pred="P1")
    prog.end_loop()
    prog.nratio_prepare(tag_e, excess, "P1", "SKEW", "SKEW")
    prog.nratio_take(tag_u, "GAIN")
    prog.nratio_divide(tag_e, "SKEW")
    prog.nratio_scale(tag_u, power, "I", "COUNT_I", "GAIN")
    prog.nratio_take(tag_e, "SKEW")
    prog.nratio_scale(tag_e, ratio, "P1", "COUNT_P1", "SKEW")
    return power, ratio


def build_program():
    prog = Program()
    v = prog.vec
    s = prog.sca

    # snapshot reads
    full = {stat: v("f_" + stat) for stat in ("SUM", "SQUARE", "DIFF", "LAG1", "LAG2", "FLAGS")}
    half = {stat: v("a_" + stat) for stat in ("SUM", "SQUARE", "DIFF")}
    prog.loop()
    for stat, dst in full.items():
        prog.op("SNAP", d=dst, snap="FULL", stat=stat)
    for stat, dst in half.items():
        prog.op("SNAP", d=dst, snap="HALF", stat=stat)
    prog.end_loop()

    # full view
    full_view = (full["SUM"], full["SQUARE"], full["DIFF"], False)
    m, var, energy, offset = view(prog, "F", full_view)
    c1, c2, f2 = v("F_c1"), v("F_c2"), v("F_f2")
    prog.loop()
    prog.op("MUL", d=c1, a=m, b=v("F_m", -1))
    prog.op("MUL", d=c2, a=m, b=v("F_m", -2))
    prog.op("ADD", d=f2, a=var, b=v("F_v", -2))
    prog.end_loop()
    prog.loop()
    prog.op("SUB", d=c1, a=full["LAG1"], b=c1)
    prog.op("SUB", d=c2, a=full["LAG2"], b=c2)
    prog.end_loop()
    prog.loop()
    prog.op("SUB", d=f2, a=f2, b=c2)
    prog.end_loop()
    prog.loop()
    prog.op("SUB", d=f2, a=f2, b=c2)
    prog.end_loop()
    prog.loop()
    prog.op("MAX", d=f2, a=f2, b=K(0))
    prog.end_loop()

    prog.release("F_t1", "F_t2")

    # noise, needed by the skew kind alone
    prog.op("MOV", d=s("nexcl"), b=HW("EXCLUDED"))
    prog.op("CMP", a=s("nexcl"), b=K(1), cond="GT", kinds=("SKEW",))
    r0, r1, r2 = s("r0"), s("r1"), s("r2")
    prog.vsum(r0, var, "I", "SKEW")
    prog.op("DIV", a=r0, b=HW("COUNT_I"), width=54, guard="SKEW")
    prog.vsum(r1, c1, "P1", "SKEW")
    prog.op("MOV", d=r0, b=DIVQ, guard="SKEW")
    prog.op("DIV", a=r1, b=HW("COUNT_P1"), width=56, guard="SKEW")
    prog.vsum(r2, c2, "P2", "SKEW")
    prog.op("MOV", d=r1, b=DIVQ, guard="SKEW")
    prog.op("DIV", a=r2, b=HW("COUNT_P2"), width=56, guard="SKEW")
    shift = s("noise_e")
    prog.op("BITLEN", d=shift, a=r0, guard="SKEW")
    prog.op("SUB", d=shift, a=shift, b=K(31), guard="SKEW")
    prog.op("MAX", d=shift, a=shift, b=K(0), guard="SKEW")
    prog.op("MOV", d=r2, b=DIVQ, guard="SKEW")
    prog.release("F_c1", "F_c2", "f_LAG1", "f_LAG2")
    r0s, r1s, r2s = s("r0s"), s("r1s"), s("r2s")
    prog.op("SHF", d=r0s, a=r0, b=shift, k=(0, "NEG_B"), guard="SKEW")
    prog.op("SHF", d=r1s, a=r1, b=shift, k=(0, "NEG_B"), guard="SKEW")
    prog.op("SHF", d=r2s, a=r2, b=shift, k=(0, "NEG_B"), guard="SKEW")
    rho1, rho2 = s("rho1"), s("rho2")
    prog.op("MOV", d=rho1, b=K(0), guard="SKEW")
    prog.op("MOV", d=rho2, b=K(0), guard="SKEW")
    prog.op("SHF", d=r1s, a=r1s, k=(30, "ZERO"), guard="SKEW")
    prog.op("SHF", d=r2s, a=r2s, k=(30, "ZERO"), guard="SKEW")
    prog.op("CMP", a=r0s, b=K(0), cond="GT", to_cf=True, guard="SKEW")
    prog.op("DIV", a=r1s, b=r0s, width=72, guard="CF_SKEW")
    prog.op("MOV", d=rho1, b=DIVQ, guard="CF_SKEW")
    prog.op("DIV", a=r2s, b=r0s, width=72, guard="CF_SKEW")
    prog.op("MAX", d=rho1, a=rho1, b=K(-(1 << 30)), guard="SKEW")
    prog.op("MIN", d=rho1, a=rho1, b=K(1 << 30), guard="SKEW")
    prog.op("MUL", d=s("sq"), a=rho1, b=rho1, guard="SKEW")
    prog.op("MOV", d=rho2, b=DIVQ, guard="CF_SKEW")
    prog.op("MAX", d=rho2, a=rho2, b=K(-(1 << 30)), guard="SKEW")
    prog.op("MIN", d=rho2, a=rho2, b=K(1 << 30), guard="SKEW")
    prog.op("SHR", d=s("sq"), a=s("sq"), k=(-30, "ZERO"), guard="SKEW")
    prog.op("SUB", d=s("ar_a"), a=K(1 << 30), b=rho2, guard="SKEW")
    prog.op("ADD", d=s("ar_b"), a=rho2, b=K(1 << 30), guard="SKEW")
    prog.op("SUB", d=s("ar_c"), a=K(1 << 30), b=s("sq"), guard="SKEW")
    prog.op("SUB", d=s("ar_b"), a=s("ar_b"), b=s("sq"), guard="SKEW")
    prog.op("SUB", d=s("ar_b"), a=s("ar_b"), b=s("sq"), guard="SKEW")
    prog.op("MOV", d=s("ar_r"), b=K(0), guard="SKEW")
    prog.op("CMP", a=s("ar_b"), b=K(0), cond="GT", to_cf=True, guard="SKEW")
    prog.op("CMP", a=s("ar_c"), b=K(0), cond="GT", to_cf=True, cf_and=True, guard="SKEW")
    prog.op("MUL", d=s("ar_ab"), a=s("ar_a"), b=s("ar_b"), guard="CF_SKEW")
    prog.op("DIV", a=s("ar_ab"), b=s("ar_c"), width=64, guard="CF_SKEW")
    prog.op("MOV", d=s("ar_r"), b=DIVQ, guard="CF_SKEW")
    prog.op("MIN", d=s("ar_r"), a=s("ar_r"), b=K(1 << 30), guard="SKEW")
    lam = s("lambda")
    prog.op("MUL", d=lam, a=r0s, b=s("ar_r"), guard="SKEW")
    prog.op("SHR", d=lam, a=lam, b=shift, k=(-30, "B"), guard="SKEW")
    prog.op("SHF", d=s("lam_q"), a=K(1), k=(48, "NEG_2N"), guard="SKEW")
    prog.op("DIV", a=s("lam_q"), b=K(12), width=30, guard="SKEW")
    prog.op("MOV", d=s("lam_cap"), b=HW("NOISE_CAP"), guard="SKEW")
    prog.op("SHF", d=s("lam_cap"), a=s("lam_cap"), k=(40, "NEG_2N"), guard="SKEW")
    prog.op("MIN", d=lam, a=lam, b=s("lam_cap"), guard="SKEW")
    prog.op("MOV", d=s("lam_q"), b=DIVQ, guard="SKEW")
    prog.op("MAX", d=lam, a=lam, b=s("lam_q"), guard="SKEW")
    lam2 = s("lambda2")
    prog.op("SHF", d=lam2, a=lam, k=(1, "ZERO"), guard="SKEW")

    # gating limits
    prog.op("MOV", d=s("plaus_o"), b=HW("PLAUS_OFF"))
    prog.op("MOV", d=s("plaus_g"), b=HW("PLAUS_GN"))
    prog.op("MOV", d=s("plaus_s"), b=HW("PLAUS_SK"))
    prog.op("MOV", d=s("half"), b=HW("HALF_K"))
    prog.op("SHF", d=s("plaus_o"), a=s("plaus_o"), k=(20, "NEG_N"))
    prog.op("SHF", d=s("plaus_g"), a=s("plaus_g"), k=(4, "ZERO"))
    prog.op("SHF", d=s("plaus_d"), a=s("plaus_s"), k=(5, "ZERO"))
    prog.op("SHF", d=s("plaus_s"), a=s("plaus_s"), k=(4, "ZERO"))
    prog.op("SHF", d=s("half"), a=s("half"), k=(42, "NEG_LG"))

    # offsets, flags and plausibility
    prog.loop()
    prog.op("CMP", a=full["FLAGS"], b=K(1), cond="ANDNZ", kinds=("OFFSET",), pred="I")
    prog.op("CMP", a=full["FLAGS"], b=K(2), cond="ANDNZ", kinds=("GAIN", "SKEW"), pred="I")
    prog.op("CMP", a=offset, b=s("plaus_o"), absolute=True, kinds=("OFFSET",), pred="I")
    prog.op("MUL", d=v("F_half_o"), a=var, b=HW("HALF_K"))
    prog.end_loop()
    prog.loop()
    prog.op("SHF", d=v("F_half_o"), a=v("F_half_o"), k=(1, "NEG_LG"))
    prog.end_loop()

    # one exclusion
    prog.op("CMP", a=s("nexcl"), b=K(0), cond="GT", to_cf=True)

    # full view ratios
    power, ratio = relative(prog, "F", var, energy, lam2)
    prog.loop()
    prog.op("SUB", d=v("F_du"), a=power, b=K(1 << 20), pred="I", guard="GAIN")
    prog.op("CMP", a=power, b=K(0), cond="LE", kinds=("GAIN",), pred="I")
    prog.op("SHF", d=v("F_e20"), a=ratio, k=(20, "ZERO"), pred="P1", guard="SKEW")
    prog.end_loop()
    prog.loop()
    prog.op("CMP", a=v("F_du"), b=s("plaus_g"), absolute=True, kinds=("GAIN",), pred="I")
    prog.end_loop()

    # double link across one excluded slot
    link_d = s("link_d")
    e2 = v("F_e2")
    prog.op("MOV", d=link_d, b=K(0))
    prog.op("CMP", a=K(1), b=HW("COUNT_P3"), cond="GT", kinds=("SKEW",), guard="CF")
    prog.loop()
    prog.op("SUB", d=e2, a=f2, b=lam2, guard="CF_SKEW")
    prog.end_loop()
    prog.loop()
    prog.op("CMP", a=e2, b=K(0), cond="LE", kinds=("SKEW",), pred="P3", guard="CF_SKEW")
    prog.end_loop()
    prog.op("CMP", a=v("F_e2", 0), b=K(0), cond="LE", kinds=("SKEW",), rot=True,
            guard="CF_SKEW")
    total = s("d_t")
    prog.vsum(total, e2, "P3", "CF_SKEW")
    prog.op("BITLEN", d=s("d_e"), a=total, guard="CF_SKEW")
    prog.op("SUB", d=s("d_e"), a=s("d_e"), b=K(32), guard="CF_SKEW")
    prog.op("MAX", d=s("d_e"), a=s("d_e"), b=K(0), guard="CF_SKEW")
    prog.op("SHF", d=s("d_ts"), a=total, b=s("d_e"), k=(0, "NEG_B"), guard="CF_SKEW")
    prog.op("DIV", a=K(1 << 56), b=s("d_ts"), width=58, guard="CF_SKEW")
    prog.op("SHF", d=s("d_x"), a=v("F_e2", 0), b=s("d_e"), k=(0, "NEG_B"), rot=True,
            guard="CF_SKEW")
    prog.op("MOV", d=s("d_q"), b=DIVQ, guard="CF_SKEW")
    prog.op("MUL", d=s("d_x"), a=s("d_q"), b=s("d_x"), guard="CF_SKEW")
    prog.op("MUL", d=s("d_x"), a=s("d_x"), b=HW("COUNT_P3"), guard="CF_SKEW")
    prog.op("SHR", d=s("d_x"), a=s("d_x"), k=(-36, "ZERO"), guard="CF_SKEW")
    prog.op("SHF", d=s("d_x"), a=s("d_x"), k=(20, "ZERO"), guard="CF_SKEW")
    prog.op("SQRT", b=s("d_x"), width=48, guard="CF_SKEW")
    prog.op("MOV", d=link_d, b=SQRTQ, guard="CF_SKEW")
    prog.op("SHF", d=link_d, a=link_d, k=(1, "ZERO"), guard="CF_SKEW")
    prog.op("SUB", d=link_d, a=link_d, b=K(1 << 21), guard="CF_SKEW")
    prog.release("F_e2", "F_f2", "f_FLAGS")

    # divides for the gains share the loop with the roots of the skew links
    gain_root, link = v("F_g"), v("F_l")
    prog.op("DIV", a=K(1), b=K(1), width=2)
    prog.loop()
    prog.op("SQRT", b=DIVQ, width=62, pred="I", poff=-1, guard="GAIN")
    prog.op("DIV", a=K(1 << 60), b=power, width=62, pred="I", guard="GAIN")
    prog.op("MOV", d=v("F_g", -1), b=SQRTQ, pred="I", guard="GAIN")
    prog.op("SQRT", b=v("F_e20"), width=48, pred="P1", guard="SKEW")
    prog.op("MOV", d=link, b=SQRTQ, pred="P1", guard="SKEW")
    prog.end_loop()
    prog.op("SQRT", b=DIVQ, width=62, pred="I", poff=-1, guard="GAIN")
    prog.op("MOV", d=v("F_g", -1), b=SQRTQ, pred="I", guard="GAIN")

    # gain residuals
    prog.loop()
    prog.op("SUB", d=gain_root, a=gain_root, b=K(1 << 20), pred="I", guard="GAIN")
    prog.op("SUB", d=link, a=link, b=K(1 << 20), pred="P1", guard="SKEW")
    prog.end_loop()
    prog.loop()
    prog.op("MUL", d=gain_root, a=gain_root, b=HW("GAIN"), pred="I", guard="GAIN")
    prog.end_loop()

    # zero mean round the closed ring
    mu = s("mu")
    prog.vsum(mu, link, "P1", "SKEW")
    prog.op("ADD", d=mu, a=mu, b=link_d, guard="SKEW")
    prog.op("SHF", d=mu, a=mu, k=(0, "NEG_LOGM"), guard="SKEW")
    prog.op("SHF", d=s("mu2"), a=mu, k=(1, "ZERO"), guard="SKEW")
    prog.loop()
    prog.op("SUB", d=link, a=link, b=mu, pred="P1", guard="SKEW")
    prog.end_loop()
    prog.op("SUB", d=link_d, a=link_d, b=s("mu2"), guard="SKEW")
    prog.op("CMP", a=link_d, b=s("plaus_d"), absolute=True, kinds=("SKEW",))
    prog.loop()
    prog.op("CMP", a=link, b=s("plaus_s"), absolute=True, kinds=("SKEW",), pred="P1")
    prog.end_loop()

    # cumulative sum from the slot after the exclusion
    tau = v("F_tau")
    prog.op("ACCSET", a=K(0), guard="SKEW")
    prog.loop()
    prog.op("MOV", d=v("F_tau", 0), b=ACC, pred="I", rot=True, guard="SKEW")
    prog.op("ACCADD", a=v("F_l", 1), pred="P1", rot=True, guard="SKEW")
    prog.end_loop()
    tau_mean = s("tau_mean")
    prog.vsum(tau_mean, tau, "I", "SKEW")
    prog.op("DIV", a=tau_mean, b=HW("COUNT_I"), width=40, guard="SKEW")
    prog.op("MOV", d=tau_mean, b=DIVQ, guard="SKEW")
    prog.loop()
    prog.op("SUB", d=tau, a=tau, b=tau_mean, pred="I", guard="SKEW")
    prog.end_loop()

    prog.release("F_m", "F_v", "F_e", "Fu_x", "F_u", "F_ep", "Fe_x", "F_eps", "F_du", "F_e20",
                 "F_l")

    # half views, b = f - a
    half_view = (half["SUM"], half["SQUARE"], half["DIFF"], True)
    ma, var_a, energy_a, offset_a = view(prog, "A", half_view)
    power_a, ratio_a = relative(prog, "A", var_a, energy_a, lam2)
    prog.release("A_m", "A_t1", "A_t2", "A_v", "A_e", "Au_x", "A_ep", "Ae_x")
    prog.loop()
    for stat in ("SUM", "SQUARE", "DIFF"):
        prog.op("SUB", d=half[stat], a=full[stat], b=half[stat])
    prog.end_loop()
    mb, var_b, energy_b, offset_b = view(prog, "B", half_view)
    power_b, ratio_b = relative(prog, "B", var_b, energy_b, lam2)

    # halves disagree
    prog.loop()
    prog.op("SUB", d=offset_a, a=offset_a, b=offset_b, pred="I")
    prog.op("SUB", d=power_a, a=power_a, b=power_b, pred="I", guard="GAIN")
    prog.op("SUB", d=ratio_a, a=ratio_a, b=ratio_b, pred="P1", guard="SKEW")
    prog.end_loop()
    prog.loop()
    prog.op("MUL", d=offset_a, a=offset_a, b=offset_a, pred="I")
    prog.op("MUL", d=power_a, a=power_a, b=power_a, pred="I", guard="GAIN")
    prog.op("MUL", d=ratio_a, a=ratio_a, b=ratio_a, pred="P1", guard="SKEW")
    prog.end_loop()
    prog.loop()
    prog.op("CMP", a=offset_a, b=v("F_half_o"), kinds=("OFFSET",), pred="I")
    prog.op("CMP", a=power_a, b=s("half"), kinds=("GAIN",), pred="I")
    prog.op("CMP", a=ratio_a, b=s("half"), kinds=("SKEW",), pred="P1")
    prog.end_loop()

    # residuals by channel
    prog.loop()
    prog.op("OUT", a=offset, kinds=("OFFSET",), pred="I", guard="OFFSET")
    prog.op("OUT", a=gain_root, kinds=("GAIN",), pred="I", guard="GAIN")
    prog.op("OUT", a=tau, kinds=("SKEW",), pred="I", guard="SKEW")
    prog.end_loop()
    prog.op("END")
    return build_table(prog)


def build_table(prog):
    """Table program, appended to the window program, one pair of codes per loop pass."""
    t = prog.tsca
    prog.table_pc = len(prog.code)

    # forward smoothing: fY of both codes, a, and {fY << 8, a} into lane RAMs 0 and 1
    part = (t("part0"), t("part1"))
    total, amp = t("total"), t("amp")
    word = (t("word0"), t("word1"))
    prog.loop("UP")
    for ram in range(LANE_RAMS_MAX):
        prog.op("HRD", d=part[ram % 2], a=(K(0) if ram < 2 else part[ram % 2]), sel=ram,
                pred="LANE", yield_point=(ram == 0))
    prog.op("ADD", d=total, a=part[0], b=part[1])
    prog.op("SHF", d=total, a=total, k=(8, "ZERO"))
    prog.op("SMOOTH", d=amp, a=total.lo, b=amp, pred="NOT_FIRST", k=(0, "NEG_SMOOTH"))
    prog.op("PACK", d=word[0], a=total.lo, b=amp)
    prog.op("SMOOTH", d=amp, a=total.hi, b=amp, k=(0, "NEG_SMOOTH"))
    prog.op("HWR", a=word[0], sel=0)
    prog.op("PACK", d=word[1], a=total.hi, b=amp)
    prog.op("HWR", a=word[1], sel=1)
    prog.end_loop()

    # backward smoothing and the width errors less their trend, {fY << 8, theta} back in place
    exc = t("exc")
    ens = t("ens")
    fu = (t("fu0"), t("fu1"))
    num = (t("num0"), t("num1"))
    den = (t("den0"), t("den1"))
    margin = (t("margin0"), t("margin1"))
    count = (t("count0"), t("count1"))
    theta = (t("theta0"), t("theta1"))
    trend = t("trend")
    prog.op("MOV", d=exc, b=HW("EXC_MIN"), yield_point=True)
    prog.op("MAX", d=exc, a=exc, b=K(1))
    prog.loop("DOWN")
    prog.op("HRD", d=word[1], a=K(0), sel=1, yield_point=True)
    prog.op("HRD", d=word[0], a=K(0), sel=0)
    prog.op("HRD", d=ens, a=K(0), sel=SEL_ENSEMBLE)
    prog.op("SMOOTH", d=fu[1], a=word[1].lo, b=fu[0], pred="NOT_LAST", k=(0, "NEG_SMOOTH"))
    prog.op("SHF", d=num[1], a=word[1].hi, k=(16, "ZERO"))
    prog.op("MAX", d=den[1], a=fu[1], b=K(1))
    prog.op("SUB", d=margin[1], a=fu[1], b=exc)
    prog.op("DIVS", a=num[1], b=den[1], width=18)
    prog.op("SMOOTH", d=fu[0], a=word[0].lo, b=fu[1], k=(0, "NEG_SMOOTH"))
    prog.op("SUB", d=count[1], a=ens.hi, b=HW("ENS_MIN"))
    prog.op("SHF", d=num[0], a=word[0].hi, k=(16, "ZERO"))
    prog.op("MIN", d=margin[1], a=margin[1], b=count[1])
    prog.op("MAX", d=den[0], a=fu[0], b=K(1))
    prog.op("SUB", d=margin[0], a=fu[0], b=exc)
    prog.op("SUB", d=count[0], a=ens.lo, b=HW("ENS_MIN"))
    prog.op("MIN", d=margin[0], a=margin[0], b=count[0])
    prog.op("MOV", d=theta[1], b=DIVQ)
    prog.op("DIVS", a=num[0], b=den[0], width=18)
    prog.op("SUB", d=theta[1], a=theta[1], b=K(1 << 16))
    prog.op("MIN", d=theta[1], a=theta[1], b=K(1 << 17))
    prog.op("CSEL", d=theta[1], a=theta[1], b=margin[1], pred="NOT_LAST")
    prog.op("SMOOTH", d=trend, a=theta[1], b=trend, pred="NOT_LAST", k=(-2, "NEG_SMOOTH"))
    prog.op("SUB", d=theta[1], a=theta[1], b=trend)
    prog.op("PACK", d=word[1], a=word[1].hi, b=theta[1])
    prog.op("HWR", a=word[1], sel=1)
    prog.op("MOV", d=theta[0], b=DIVQ)
    prog.op("SUB", d=theta[0], a=theta[0], b=K(1 << 16))
    prog.op("MIN", d=theta[0], a=theta[0], b=K(1 << 17))
    prog.op("CSEL", d=theta[0], a=theta[0], b=margin[0], pred="NOT_FIRST")
    prog.op("SMOOTH", d=trend, a=theta[0], b=trend, k=(-2, "NEG_SMOOTH"))
    prog.op("SUB", d=theta[0], a=theta[0], b=trend)
    prog.op("PACK", d=word[0], a=word[0].hi, b=theta[0])
    prog.op("HWR", a=word[0], sel=0)
    prog.end_loop()

    # code centers and the weighted sums, the centers back in place
    edge = t("edge")
    half = (t("half0"), t("half1"))
    weight = (t("weight0"), t("weight1"))
    center = (t("center0"), t("center1"))
    wx = (t("wx0"), t("wx1"))
    xs = (HW("X_EVEN"), HW("X_ODD"))
    prog.op("MOV", d=edge, b=K(0), yield_point=True)
    prog.op("MCLR")
    prog.loop("UP")
    prog.op("HRD", d=word[0], a=K(0), sel=0, yield_point=True)
    prog.op("HRD", d=word[1], a=K(0), sel=1)
    for code in (0, 1):
        prog.op("SHF", d=half[code], a=word[code].los, k=(-1, "ZERO"))
        prog.op("SHF", d=weight[code], a=word[code].hi, k=(0, "NEG_WEIGHT"))
        prog.op("ADD", d=center[code], a=edge, b=half[code])
        prog.op("ADD", d=edge, a=edge, b=word[code].los)
        prog.op("MUL", d=wx[code], a=weight[code], b=xs[code])
        prog.op("SHR", d=center[code], a=center[code], k=(-8, "ZERO"), width=16)
        prog.op("MACC", a=weight[code], b=K(1), sel=0)
        prog.op("HWR", a=center[code], sel=code)
        prog.op("MACC", a=weight[code], b=center[code], sel=3)
        prog.op("MACC", a=wx[code], b=K(1), sel=1)
        prog.op("MACC", a=wx[code], b=xs[code], sel=2)
        prog.op("MACC", a=wx[code], b=center[code], sel=4)
    prog.end_loop()

    # weighted mean and slope
    s0, s1, s2, t0, txc = t("s0"), t("s1"), t("s2"), t("t0"), t("txc")
    xm, cm, sxx, sxc, beta = t("xm"), t("cm"), t("sxx"), t("sxc"), t("beta")
    tmp, tmp2 = t("tmp"), t("tmp2")
    prog.op("MOV", d=s0, b=MACC(0), yield_point=True)
    prog.op("MOV", d=s1, b=MACC(1))
    prog.op("MOV", d=s2, b=MACC(2))
    prog.op("MOV", d=t0, b=MACC(3))
    prog.op("MOV", d=txc, b=MACC(4))
    prog.op("SHF", d=den[0], a=s0, k=(1, "ZERO"))
    prog.op("SHF", d=num[0], a=s1, k=(1, "ZERO"))
    prog.op("SHF", d=num[1], a=t0, k=(1, "ZERO"))
    prog.op("ADD", d=num[0], a=num[0], b=s0)
    prog.op("ADD", d=num[1], a=num[1], b=s0)
    prog.op("DIV", a=num[0], b=den[0], width=48)
    prog.op("MOV", d=xm, b=DIVQ)
    prog.op("DIV", a=num[1], b=den[0], width=48)
    prog.op("MUL", d=tmp, a=s1, b=xm)
    prog.op("MUL", d=tmp2, a=xm, b=xm)
    prog.op("MUL", d=sxc, a=t0, b=xm)
    prog.op("MUL", d=wx[0], a=s0, b=xm)
    prog.op("SHF", d=tmp, a=tmp, k=(1, "ZERO"))
    prog.op("MUL", d=tmp2, a=s0, b=tmp2)
    prog.op("SUB", d=sxx, a=s2, b=tmp)
    prog.op("SUB", d=sxc, a=txc, b=sxc)
    prog.op("ADD", d=sxx, a=sxx, b=tmp2)
    prog.op("MOV", d=cm, b=DIVQ)
    prog.op("MUL", d=tmp, a=s1, b=cm)
    prog.op("MUL", d=wx[0], a=wx[0], b=cm)
    prog.op("MAX", d=den[1], a=sxx, b=K(1))
    prog.op("SUB", d=margin[0], a=sxx, b=K(1))
    prog.op("SUB", d=sxc, a=sxc, b=tmp)
    prog.op("ADD", d=sxc, a=sxc, b=wx[0])
    prog.op("SHF", d=num[1], a=sxc, k=(16, "ZERO"))
    prog.op("DIVS", a=num[1], b=den[1], width=32)
    prog.op("MOV", d=beta, b=DIVQ)
    prog.op("SHR", d=beta, a=beta, k=(0, "ZERO"), width=32)
    prog.op("CSEL", d=beta, a=beta, b=margin[0])
    prog.op("MOV", d=theta[1], b=K(-128))

    # deltas with the monotone rule, one pair written to every copy of the spare
    offset = (t("offset0"), t("offset1"))
    raw = (t("raw0"), t("raw1"))
    delta = (theta[0], theta[1])
    prog.loop("UP")
    prog.op("HRD", d=word[0], a=K(0), sel=0, yield_point=True)
    prog.op("HRD", d=word[1], a=K(0), sel=1)
    prog.op("SUB", d=offset[0], a=xm, b=xs[0])
    prog.op("SUB", d=offset[1], a=xm, b=xs[1])
    prog.op("SUB", d=raw[0], a=word[0].los, b=cm)
    prog.op("MUL", d=offset[0], a=offset[0], b=beta)
    prog.op("SUB", d=raw[1], a=word[1].los, b=cm)
    prog.op("MUL", d=offset[1], a=offset[1], b=beta)
    prog.op("SHF", d=raw[0], a=raw[0], k=(16, "ZERO"))
    prog.op("SHF", d=raw[1], a=raw[1], k=(16, "ZERO"))
    prog.op("ADD", d=raw[0], a=raw[0], b=offset[0])
    prog.op("ADD", d=raw[1], a=raw[1], b=offset[1])
    prog.op("SHR", d=raw[0], a=raw[0], k=(-20, "ZERO"), width=8)
    prog.op("SUB", d=delta[1], a=delta[1], b=K(16))
    prog.op("SHR", d=raw[1], a=raw[1], k=(-20, "ZERO"), width=8)
    prog.op("MAX", d=delta[0], a=raw[0], b=delta[1])
    prog.op("SUB", d=delta[1], a=delta[0], b=K(16))
    prog.op("MAX", d=delta[1], a=raw[1], b=delta[1])
    prog.op("TWR", a=delta[0], b=delta[1])
    prog.end_loop()

    prog.op("VSTART", yield_point=True)
    prog.op("END")
    return prog


# worst-case length, every instruction enabled and no snapshot stall
def worst_cycles(prog, channels):
    code = prog.code
    reads_a = {"ADD", "SUB", "SUBMAX", "MAX", "MIN", "SHF", "SHR", "BITLEN", "MUL", "ACCSET",
               "ACCADD", "CMP", "DIV", "OUT"}
    reads_b = {"ADD", "SUB", "SUBMAX", "MAX", "MIN", "MOV", "MUL", "CMP", "DIV", "SQRT"}
    writes = {"ADD", "SUB", "SUBMAX", "MAX", "MIN", "SHF", "SHR", "BITLEN", "MOV", "MUL", "SNAP"}

    def address(operand, count, rot_slot):
        if operand is None:
            return None
        if not operand.idx:
            return operand.addr
        return operand.addr + ((count + operand.off + rot_slot) % channels)

    ready = {}
    flags_ready = {"OFFSET": 0, "GAIN": 0, "SKEW": 0, "CF": 0}
    guard_flags = {"NONE": (), "OFFSET": ("OFFSET",), "GAIN": ("GAIN",), "SKEW": ("SKEW",),
                   "CF": ("CF",), "NOT_CF": ("CF",), "CF_SKEW": ("CF", "SKEW")}
    div_free = 0
    sqrt_free = 0
    cycle = -1
    pc = 0
    count = 0
    loop_pc = 0
    rot_slot = 0
    while True:
        word = code[pc]
        t = cycle + 1
        rs = rot_slot if word["rot"] else 0
        if word["asrc"] == "RAM" and word["op"] in reads_a:
            t = max(t, ready.get(address(word["a"], count, rs), 0))
        shift_b = word["op"] in ("SHF", "SHR") and word["kbase"] in ("B", "NEG_B")
        if word["bsrc"] == "RAM" and (word["op"] in reads_b or shift_b):
            t = max(t, ready.get(address(word["b"], count, rs), 0))
        for flag in guard_flags[word["guard"]]:
            t = max(t, flags_ready[flag])
        if word["op"] == "DIV" or word["bsrc"] == "DIV":
            t = max(t, div_free)
        if word["op"] == "SQRT" or word["bsrc"] == "SQRT":
            t = max(t, sqrt_free)
        cycle = t
        op = word["op"]
        if op in writes:
            latency = MUL_LATENCY if op == "MUL" else ALU_LATENCY
            ready[address(word["d"], count, rs)] = t + latency
        if op == "CMP":
            for flag in (("CF",) if word["to_cf"] else word["kinds"]):
                flags_ready[flag] = t + FLAG_LATENCY
        if op == "DIV":
            div_free = t + 3 + div_steps(word["width"])
        if op == "SQRT":
            sqrt_free = t + 2 + sqrt_steps(word["width"])
        if op == "END":
            return cycle + DONE_LATENCY
        if op == "LOOP":
            loop_pc = pc + 1
            count = 0
            pc += 1
        elif word["loop_end"] and count != channels - 1:
            count += 1
            pc = loop_pc
        else:
            if word["loop_end"]:
                count = 0
            pc += 1


# worst-case length of the table program at resolution n, every instruction enabled, the spare
# free and the histogram port answering at once; also the longest run between yield points
def table_cycles(prog, width):
    code = prog.code
    pairs = 1 << (width - 1)
    reads_a = {"ADD", "SUB", "MAX", "MIN", "SHF", "SHR", "MUL", "DIV", "PACK", "SMOOTH", "CSEL",
               "DIVS", "MACC", "HWR", "TWR", "HRD"}
    reads_b = {"ADD", "SUB", "MAX", "MIN", "MOV", "MUL", "DIV", "PACK", "SMOOTH", "CSEL", "DIVS",
               "MACC", "TWR"}
    writes = {"ADD", "SUB", "MAX", "MIN", "SHF", "SHR", "MOV", "MUL", "PACK", "SMOOTH", "CSEL",
              "HRD"}
    ready = {}
    div_free = 0
    macc_free = 0
    hist_writes = []
    twr_free = 0
    cycle = -1
    start = None
    last_yield = None
    segment = 0
    pc = prog.table_pc
    pair = 0
    loop_pc = 0
    lmode = "UP"
    while True:
        word = code[pc]
        t = cycle + 1
        op = word["op"]
        if word["asrc"] == "RAM" and op in reads_a and word["a"] is not None:
            t = max(t, ready.get(word["a"].addr, 0))
        shift_b = op in ("SHF", "SHR") and word["kbase"] in ("B", "NEG_B")
        if word["bsrc"] == "RAM" and (op in reads_b or shift_b) and word["b"] is not None:
            t = max(t, ready.get(word["b"].addr, 0))
        if op in ("DIV", "DIVS") or word["bsrc"] == "DIV":
            t = max(t, div_free)
        if word["bsrc"] == "MACC":
            t = max(t, macc_free)
        if op in ("TWR", "VSTART"):
            t = max(t, twr_free)
        if op == "HRD":
            while any(t - issued in (1, 2) for issued in hist_writes):
                t += 1
        if start is None:
            start = t
        if word["yield_point"]:
            if last_yield is not None:
                segment = max(segment, t - last_yield)
            last_yield = t
        cycle = t
        if op in writes:
            ready[word["d"].addr] = t + (MUL_LATENCY if op == "MUL" else ALU_LATENCY)
        if op in ("DIV", "DIVS"):
            div_free = t + 3 + div_steps(word["width"])
        if op in ("MACC", "MCLR"):
            macc_free = t + 5
        if op == "HWR":
            hist_writes = [issued for issued in hist_writes if t - issued < 2] + [t]
        if op == "TWR":
            twr_free = t + 3
        if op == "END":
            total = cycle + DONE_LATENCY - start
            return total, max(segment, cycle - last_yield + DONE_LATENCY)
        if op == "LOOP":
            lmode = word["lmode"]
            pair = 0 if lmode == "UP" else pairs - 1
            loop_pc = pc + 1
            pc += 1
        elif word["loop_end"] and pair != (pairs - 1 if lmode == "UP" else 0):
            pair += 1 if lmode == "UP" else -1
            pc = loop_pc
        else:
            pc += 1


# field order, widths and codes of ucode_t in rtl/sco_solver_pkg.sv
OPS = ["NOP", "ADD", "SUB", "SUBMAX", "MAX", "MIN", "SHF", "SHR", "BITLEN", "MOV", "MUL",
       "ACCSET", "ACCADD", "CMP", "DIV", "SQRT", "OUT", "SNAP", "LOOP", "END", "PACK", "SMOOTH",
       "CSEL", "DIVS", "MACC", "MCLR", "HRD", "HWR", "TWR", "VSTART"]
ASRC = ["RAM", "CONST", "ACC"]
BSRC = ["RAM", "CONST", "HW", "ACC", "DIV", "SQRT", "MACC"]
FIELD = ["WORD", "LOW", "HIGH", "LOWS"]
LMODE = ["SLOTS", "UP", "DOWN"]
HWSRC = ["COUNT_I", "COUNT_P1", "COUNT_P2", "COUNT_P3", "EXCLUDED", "HALF_K", "PLAUS_OFF",
         "PLAUS_GN", "PLAUS_SK", "NOISE_CAP", "GAIN", "X_EVEN", "X_ODD", "EXC_MIN", "ENS_MIN"]
PRED = ["ALL", "I", "P1", "P2", "P3", "LANE", "NOT_FIRST", "NOT_LAST"]
GUARD = ["NONE", "OFFSET", "GAIN", "SKEW", "CF", "NOT_CF", "CF_SKEW"]
# code 1 is unused
KBASE = {"ZERO": 0, "NEG_LG": 2, "NEG_N": 3, "NEG_2N": 4, "NEG_LOGM": 5, "B": 6, "NEG_B": 7,
         "NEG_SMOOTH": 8, "NEG_WEIGHT": 9}
COND = ["GT", "LE", "ANDNZ"]
SNAP = ["FULL", "HALF"]
STAT = ["SUM", "SQUARE", "DIFF", "LAG1", "LAG2", "DIFF2", "OVERRANGE", "FLAGS"]
ADDR_W = 9
UCODE_W = 117


def pack(word):
    fields = []

    def put(value, width):
        assert 0 <= value < (1 << width), (value, width)
        fields.append((value, width))

    def operand(op):
        if op is None:
            put(0, 1 + 4 + ADDR_W)
        else:
            put((int(op.idx) << (4 + ADDR_W)) | (op.off << ADDR_W) | op.addr, 1 + 4 + ADDR_W)

    kinds = 0
    for kind in word["kinds"]:
        kinds |= {"OFFSET": 1, "GAIN": 2, "SKEW": 4}[kind]
    put(OPS.index(word["op"]), 5)
    operand(word["d"])
    operand(word["a"])
    operand(word["b"])
    put(ASRC.index(word["asrc"]), 2)
    put(BSRC.index(word["bsrc"]), 3)
    put(FIELD.index(word["a"].field if word["a"] is not None else "WORD"), 2)
    put(FIELD.index(word["b"].field if word["b"] is not None else "WORD"), 2)
    put(word["sel"], 4)
    put(LMODE.index(word["lmode"]), 2)
    put(int(word["yield_point"]), 1)
    put(word["konst"], 5)
    put(HWSRC.index(word["hw"]), 4)
    put(PRED.index(word["pred"]), 3)
    put(word["poff"], 4)
    put(int(word["rot"]), 1)
    put(GUARD.index(word["guard"]), 3)
    put(int(word["loop_end"]), 1)
    put(int(word["double"]), 1)
    put(word["kimm"] & 0xFF, 8)
    put(KBASE[word["kbase"]], 4)
    put(COND.index(word["cond"]), 2)
    put(int(word["absolute"]), 1)
    put(kinds, 3)
    put(int(word["to_cf"]), 1)
    put(int(word["cf_and"]), 1)
    put(word["width"], 7)
    put(SNAP.index(word["snap"]), 1)
    put(STAT.index(word["stat"]), 4)
    value = 0
    total = 0
    for field, width in fields:
        value = (value << width) | field
        total += width
    assert total == UCODE_W
    return value


def source_text(prog, word, side):
    kind = word[side + "src"]
    if kind == "RAM":
        operand = word[side]
        return operand.text() if operand is not None else ""
    if kind == "CONST":
        return str(prog.consts[word["konst"]])
    if kind == "HW":
        return word["hw"].lower()
    if kind == "MACC":
        return "macc%d" % word["sel"]
    return kind.lower()


def disassemble(prog, word):
    op = word["op"]
    parts = [op.lower()]
    if word["d"] is not None:
        parts.append(word["d"].text())
    if op in ("ADD", "SUB", "SUBMAX", "MAX", "MIN", "MUL", "CMP", "DIV", "SHF", "SHR", "BITLEN",
              "ACCSET", "ACCADD", "OUT", "PACK", "SMOOTH", "CSEL", "DIVS", "MACC", "HWR", "TWR",
              "HRD"):
        parts.append(source_text(prog, word, "a"))
    if op in ("ADD", "SUB", "SUBMAX", "MAX", "MIN", "MUL", "CMP", "DIV", "MOV", "SQRT", "PACK",
              "SMOOTH", "CSEL", "DIVS", "MACC", "TWR") or (
            op in ("SHF", "SHR") and word["kbase"] in ("B", "NEG_B")):
        parts.append(source_text(prog, word, "b"))
    if op in ("HRD", "HWR"):
        parts.append("ens" if word["sel"] == SEL_ENSEMBLE else "ram%d" % word["sel"])
    if op == "MACC":
        parts.append("macc%d" % word["sel"])
    if op == "LOOP" and word["lmode"] != "SLOTS":
        parts.append("pairs " + word["lmode"].lower())
    if op == "SNAP":
        parts.append("%s.%s" % (word["snap"].lower(), word["stat"].lower()))
    if op in ("SHF", "SHR", "SMOOTH"):
        parts.append("k %d%s" % (word["kimm"], "" if word["kbase"] == "ZERO"
                                 else " " + word["kbase"].lower()))
    if op in ("DIV", "SQRT", "DIVS") or (op == "SHR" and word["width"]):
        parts.append("w %d" % word["width"])
    if op == "CMP":
        parts.append(word["cond"].lower() + (" abs" if word["absolute"] else ""))
        parts.append("cf" if word["to_cf"] else "/".join(k.lower() for k in word["kinds"]))
    if op == "OUT":
        parts.append(word["kinds"][0].lower())
    if word["pred"] != "ALL":
        parts.append("if " + word["pred"])
    if word["guard"] != "NONE":
        parts.append("unless " + word["guard"].lower())
    if word["rot"]:
        parts.append("rotated")
    if word["loop_end"]:
        parts.append("next")
    if word["yield_point"]:
        parts.append("yield")
    return " ".join(part for part in parts if part)


def emit(prog, path):
    counts = {m: worst_cycles(prog, m) for m in BUILDS_M}
    tables = {n: table_cycles(prog, n) for n in BUILDS_N}
    lines = []
    lines.append("// generated by rtl/gen/sco_solver_ucode_gen.py, do not edit")
    lines.append("package sco_solver_ucode_pkg;")
    lines.append("")
    lines.append("  import sco_pkg::*;")
    lines.append("  import sco_solver_pkg::*;")
    lines.append("")
    lines.append("  localparam int unsigned UCODE_LEN = %d;" % len(prog.code))
    lines.append("  localparam int unsigned UCODE_W = %d;" % UCODE_W)
    lines.append("")
    lines.append("  // issue cycles from start to done without snapshot stalls")
    lines.append("  localparam int unsigned WORST_CYCLES =")
    for m in BUILDS_M[:-1]:
        lines.append("      (NUM_CHANNELS == %d) ? %d :" % (m, counts[m]))
    lines.append("      %d;" % counts[BUILDS_M[-1]])
    lines.append("")
    lines.append("  // table program: first word, issue cycles from start to done with the spare free,")
    lines.append("  // and the longest run between two yield points")
    lines.append("  localparam int unsigned TABLE_PC = %d;" % prog.table_pc)
    lines.append("  localparam int unsigned TABLE_WORST_CYCLES =")
    for n in BUILDS_N[:-1]:
        lines.append("      (CODE_WIDTH == %d) ? %d :" % (n, tables[n][0]))
    lines.append("      %d;" % tables[BUILDS_N[-1]][0])
    lines.append("  localparam int unsigned TABLE_SEGMENT_CYCLES = %d;"
                 % max(seg for _, seg in tables.values()))
    lines.append("")
    lines.append("  localparam word_t UCODE_CONST[32] = '{")
    consts = prog.consts + [0] * (32 - len(prog.consts))
    for index, value in enumerate(consts):
        sep = "," if index < 31 else ""
        sign = "-" if value < 0 else ""
        lines.append("      %s%d'sd%d%s" % (sign, WORD_W, abs(value), sep))
    lines.append("  };")
    lines.append("")
    lines.append("  localparam ucode_t UCODE_ROM[UCODE_LEN] = '{")
    digits = (UCODE_W + 3) // 4
    for index, word in enumerate(prog.code):
        sep = "," if index < len(prog.code) - 1 else ""
        lines.append("      %d'h%0*x%s  // %3d %s" % (UCODE_W, digits, pack(word), sep, index,
                                                     disassemble(prog, word)))
    lines.append("  };")
    lines.append("")
    lines.append("  localparam int unsigned UCODE_INDEX_W = $clog2(UCODE_LEN);")
    lines.append("")
    lines.append("  function automatic ucode_t ucode_fetch(pc_t pc);")
    lines.append("    return (pc < pc_t'(UCODE_LEN)) ? UCODE_ROM[pc[UCODE_INDEX_W-1:0]] : '0;")
    lines.append("  endfunction")
    lines.append("")
    lines.append("endpackage")
    pathlib.Path(path).write_text("\n".join(lines) + "\n")
    return counts, tables


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(pathlib.Path(__file__).resolve().parents[1]
                                             / "sco_solver_ucode_pkg.sv"))
    args = parser.parse_args()
    prog = build_program()
    counts, tables = emit(prog, args.out)
    print("%d words, %d constants, %d scalars, %d table scalars" % (
        len(prog.code), len(prog.consts), len(prog.scalars), len(prog.table_scalars)))
    for m, cycles in counts.items():
        print("window program, M = %2d: %d cycles" % (m, cycles))
    for n, (cycles, segment) in tables.items():
        bound = 1 << (n + 6)
        print("table program, N = %2d: %d cycles of %d, %.1f a pair, segment %d" % (
            n, cycles, bound, cycles / (1 << (n - 1)), segment))
        assert cycles <= bound, "table program exceeds 2^(N+6) cycles"
        assert segment <= CHUNK_CYCLES, "yield points too far apart"


if __name__ == "__main__":
    main()
