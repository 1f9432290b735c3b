#!/usr/bin/env python3
"""Assemble rtl/ucode/ovf_ucode.asm into the ROM table rtl/ovf_ucode_rom.sv."""
import argparse
import math
import re
import struct
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SOURCE = ROOT / "rtl/ucode/ovf_ucode.asm"
TARGET = ROOT / "rtl/ovf_ucode_rom.sv"

PC_WIDTH = 10
IMM_WORDS = 16
LANE_REGS = [42, 42, 42, 42, 42, 42, 18, 44]  # register file sizes, as in ovf_mx_engine

# Micro-instruction fields, most significant first, as in ovf_useq
FIELDS = [
    ("ctl", 3), ("cond", 2), ("target", PC_WIDTH), ("lanes", 8), ("ra", 6), ("rb", 6),
    ("rel", 1), ("a_sel", 3), ("b_sel", 3), ("c_sel", 3), ("latch_word", 2),
    ("negate_product", 1), ("negate_addend", 1), ("wd", 6), ("alt_dest", 1),
    ("alt_lane", 3), ("distance", 1), ("bus_src", 3), ("bus_idx", 9),
    ("meas_capture", 1), ("meas_operand", 2), ("meas_call", 1), ("meas_func", 3),
    ("const_write", 1), ("const_idx", 5), ("buf_capture", 1), ("buf_clear", 1), ("buf_load", 1),
    ("buf_sel", 2), ("buf_word", 2), ("trk", 2), ("trk_row", 4), ("trk_buf", 2),
    ("trk_mask", 4), ("batch_ack", 1), ("fin", 1), ("fin_hit", 1),
]
WIDTH = sum(w for _, w in FIELDS)

CTL = {"next": 0, "jmp": 1, "miss": 2, "wbatch": 3, "wlast": 3, "wgate": 4, "wmeas": 5,
       "end": 6, "gend": 6}
COND = {"miss": 0, "jmp": 1, "wlast": 2, "gend": 3}
SEL = {"bus": 2, "y0": 3, "y1": 3, "y2": 3, "one": 4, "zero": 5, "nzero": 6}
LATCH = {"y0": 0, "y1": 1, "y2": 2}
FUNCS = {"MODEL": 0, "RSQRT": 1, "RECIP": 2, "SQRT": 3, "SINCOS": 4}
KINDS = ["SETUP", "PREDICT", "GATE", "ASSOC", "UPDATE", "BIRTH"]
BUS = {"lane": 1, "const": 2, "ctx": 3, "meas": 4, "birth": 5, "imm": 6, "buf": 7}


class AsmError(Exception):
    pass


def f32_bits(value):
    return struct.unpack(">I", struct.pack(">f", value))[0]


def cov_word(i, j):
    """Record word of covariance term (i, j), upper part stored by rows."""
    i, j = min(i, j), max(i, j)
    return 10 + i * 6 - i * (i - 1) // 2 + (j - i)


def cov_ij(word):
    """Covariance term (i, j) held in record word 10 to 30."""
    return next((i, j) for i in range(6) for j in range(i, 6) if cov_word(i, j) == word)


def namespace():
    ns = {"range": range, "len": len, "list": list, "cov_word": cov_word, "cov_ij": cov_ij,
          "all": range(8)}
    ns.update({name: name for name in SEL})
    ns.update({name: name for name in FUNCS})
    ns["lane"] = lambda lane, reg: ("lane", (lane << 6) | reg)
    ns["const"] = lambda idx: ("const", idx)
    ns["ctx"] = lambda idx: ("ctx", idx)
    ns["meas"] = lambda idx: ("meas", idx)
    ns["birth"] = lambda idx: ("birth", idx)
    ns["imm"] = lambda value: ("imm", float(value))
    ns["buf"] = lambda b, w: ("buf", (b << 2) | w)
    ns["word"] = lambda w: ("buf", (((w // 4) - 1) % 4 << 2) | (w % 4))
    return ns


def substitute(expr, ns):
    """Text of {expr}: strings as they are, other values without spaces."""
    value = eval(expr, ns)
    return value if isinstance(value, str) else str(value).replace(" ", "")


def expand(lines, ns):
    """Unroll .def/.for/.if and substitute {expr}; return (text, line number)."""
    out = []
    pos = 0

    def block(start):
        depth, k = 0, start
        while k < len(lines):
            word = lines[k][1].split()[:1]
            if word and word[0] in (".for", ".if"):
                depth += 1
            elif word and word[0] in (".end", ".endif"):
                if depth == 0:
                    return k
                depth -= 1
            k += 1
        raise AsmError(f"line {lines[start - 1][0]}: unterminated block")

    while pos < len(lines):
        num, text = lines[pos]
        words = text.split()
        if not words:
            pos += 1
            continue
        if words[0] == ".def":
            ns[words[1]] = eval(" ".join(words[2:]), ns)
            pos += 1
        elif words[0] == ".for":
            stop = block(pos + 1)
            body = lines[pos + 1:stop]
            for value in eval(" ".join(words[3:]), ns):
                ns[words[1]] = value
                out.extend(expand(body, ns))
            pos = stop + 1
        elif words[0] == ".if":
            stop = block(pos + 1)
            if eval(" ".join(words[1:]), ns):
                out.extend(expand(lines[pos + 1:stop], ns))
            pos = stop + 1
        else:
            out.append((num, re.sub(r"\{([^}]*)\}", lambda m: substitute(m.group(1), ns), text)))
            pos += 1
    return out


def lane_mask(value):
    lanes = [value] if isinstance(value, int) else list(value)
    mask = 0
    for lane in lanes:
        if not 0 <= lane < 8:
            raise AsmError(f"lane {lane} out of range")
        mask |= 1 << lane
    return mask


def encode(tokens, ns, labels, imms):
    f = {name: 0 for name, _ in FIELDS}
    ops = {}
    regs = []
    mov = False
    for tok in tokens:
        key, _, arg = tok.partition("=")
        val = eval(arg, ns) if arg and key not in CTL else arg
        if key in ("fma", "mov"):
            f["lanes"] = lane_mask(val)
            mov = key == "mov"
        elif key in ("a", "b", "c"):
            ops[key] = val
        elif key == "d":
            f["wd"] = val
        elif key == "x":
            f["alt_dest"], f["alt_lane"], f["rb"] = 1, val[0], val[1]
        elif key in ("np", "na", "rel", "dist", "ack"):
            f[{"np": "negate_product", "na": "negate_addend", "ack": "batch_ack",
               "dist": "distance"}.get(key, key)] = 1
        elif key == "bus":
            kind, idx = val
            if kind == "imm":
                if idx not in imms:
                    imms.append(idx)
                idx = imms.index(idx)
            f["bus_src"], f["bus_idx"] = BUS[kind], idx
        elif key == "mop":
            f["meas_capture"], f["meas_operand"] = 1, val
        elif key == "call":
            f["meas_call"], f["meas_func"] = 1, FUNCS[val]
        elif key == "cst":
            f["const_write"], f["const_idx"] = 1, val
        elif key == "cap":
            f["buf_capture"], f["buf_sel"], f["buf_word"] = 1, val[0], val[1]
        elif key == "ld":
            f["buf_load"], f["buf_sel"], f["bus_idx"] = 1, val[0], val[1]
        elif key == "clr":
            f["buf_clear"], f["buf_sel"] = 1, val
        elif key == "trd":
            f["trk"], f["trk_row"], f["trk_buf"] = 1, val[0], val[1]
        elif key == "twr":
            f["trk"], f["trk_row"], f["trk_buf"], f["trk_mask"] = 2, val[0], val[1], val[2]
        elif key == "fin":
            f["fin"], f["fin_hit"] = 1, val
        elif key in CTL:
            f["ctl"] = CTL[key]
            if key in COND:
                f["cond"] = COND[key]
            if arg:
                if arg not in labels:
                    raise AsmError(f"unknown label {arg}")
                f["target"] = labels[arg]
        else:
            raise AsmError(f"unknown item {tok}")
    if mov:
        ops.setdefault("a", "bus")
        ops.setdefault("b", "one")
        ops.setdefault("c", "nzero")
    if f["lanes"] and set(ops) != {"a", "b", "c"}:
        raise AsmError("a lane op needs a, b and c")
    for key in ("a", "b", "c"):
        val = ops.get(key)
        if val is None:
            continue
        if isinstance(val, int):
            if val not in regs:
                regs.append(val)
            sel = regs.index(val)
        else:
            sel = SEL[val]
            if val in LATCH:
                f["latch_word"] = LATCH[val]
        f[key + "_sel"] = sel
    if len(regs) > 2 or (regs and f["alt_dest"] and len(regs) > 1):
        raise AsmError("too many register operands")
    if regs:
        f["ra"] = regs[0]
    if len(regs) > 1:
        f["rb"] = regs[1]
    if f["trk"] and f["meas_call"]:
        raise AsmError("one handshake per instruction")
    if f["meas_call"] and f["meas_capture"] and f["bus_src"] != BUS["birth"]:
        raise AsmError("a call captures its own operand only from the birth detection")
    if f["trk"] == 2 and f["buf_capture"] and f["buf_sel"] == f["trk_buf"]:
        raise AsmError("write of a row buffer captured in the same instruction")
    for lane in range(8):
        if not f["lanes"] >> lane & 1:
            continue
        offset = lane if f["rel"] else 0
        used = [regs[0] + offset] if regs else []
        used += regs[1:]
        if f["alt_dest"] and f["alt_lane"] == lane:
            used.append(f["rb"])
        else:
            used.append(f["wd"] + offset)
        for reg in used:
            if not 0 <= reg < LANE_REGS[lane]:
                raise AsmError(f"register {reg} out of range in lane {lane}")
    if f["bus_src"] == BUS["lane"]:
        lane, reg = f["bus_idx"] >> 6, f["bus_idx"] & 63
        if reg >= LANE_REGS[lane]:
            raise AsmError(f"register {reg} out of range in lane {lane}")
    word = 0
    for name, width in FIELDS:
        if not 0 <= f[name] < (1 << width):
            raise AsmError(f"field {name} value {f[name]} does not fit")
        word = (word << width) | f[name]
    return word


def assemble(path):
    raw = [(n + 1, line.split("#")[0].rstrip()) for n, line in enumerate(path.read_text().splitlines())]
    ns = namespace()
    lines = expand(raw, ns)
    labels, body = {}, []
    for num, text in lines:
        text = text.strip()
        if text.endswith(":"):
            labels[text[:-1]] = len(body)
        elif text:
            body.append((num, text))
    imms, words = [], []
    for num, text in body:
        try:
            words.append(encode(text.split(), ns, labels, imms))
        except (AsmError, KeyError, NameError, SyntaxError, TypeError) as err:
            raise AsmError(f"line {num}: {err}: {text}") from err
    missing = [k for k in KINDS if k not in labels]
    if missing or len(imms) > IMM_WORDS or len(words) > (1 << PC_WIDTH):
        raise AsmError(f"missing entries {missing} or table too large")
    return words, labels, imms


def render(words, labels, imms):
    hexw = (WIDTH + 3) // 4
    out = [
        "// Generated by scripts/ucode_asm.py from rtl/ucode/ovf_ucode.asm, do not edit.",
        "module ovf_ucode_rom",
        "  import ovf_pkg::*;",
        "#(",
        f"  parameter int unsigned PcWidth = {PC_WIDTH},",
        f"  parameter int unsigned Width   = {WIDTH}",
        ") (",
        "  input  logic [PcWidth-1:0] addr_i,",
        "  output logic [Width-1:0]   data_o,",
        "  input  ovf_step_e          kind_i,",
        "  output logic [PcWidth-1:0] entry_o,",
        "  input  logic [3:0]         imm_idx_i,",
        "  output f32_t               imm_o",
        ");",
        "",
        f"  localparam int unsigned RomWidth = {WIDTH};",
        "",
        "  if (Width != RomWidth) begin : g_width_check",
        "    $error(\"micro-instruction width differs from the ROM\");",
        "  end",
        "",
        "  // ENTRY POINTS",
        "  always_comb begin",
        "    unique case (kind_i)",
    ]
    enum = {"SETUP": "StepSetup", "PREDICT": "StepPredict", "GATE": "StepGate",
            "ASSOC": "StepAssoc", "UPDATE": "StepUpdate", "BIRTH": "StepBirth"}
    for kind in KINDS:
        out.append(f"      {enum[kind]}: entry_o = PcWidth'({labels[kind]});")
    out += ["      default: entry_o = '0;", "    endcase", "  end", "",
            "  // IMMEDIATES", "  always_comb begin", "    unique case (imm_idx_i)"]
    for idx, value in enumerate(imms):
        out.append(f"      4'd{idx}: imm_o = 32'h{f32_bits(value):08x};  // {value!r}")
    out += ["      default: imm_o = '0;", "    endcase", "  end", "",
            "  // MICROCODE", "  always_comb begin", "    unique case (addr_i)"]
    for addr, word in enumerate(words):
        out.append(f"      {PC_WIDTH}'d{addr}: data_o = {WIDTH}'h{word:0{hexw}x};")
    out += ["      default: data_o = '0;", "    endcase", "  end", "", "endmodule", ""]
    return "\n".join(out)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true", help="fail when the ROM file is stale")
    args = parser.parse_args()
    try:
        text = render(*assemble(SOURCE))
    except AsmError as err:
        sys.exit(f"ucode_asm: {err}")
    if args.check:
        if not TARGET.exists() or TARGET.read_text() != text:
            sys.exit(f"ucode_asm: {TARGET.relative_to(ROOT)} is stale")
        return
    TARGET.write_text(text)
    print(f"ucode_asm: {len(text.splitlines())} lines, {text.count(chr(10) + '      ' + str(PC_WIDTH))} words")


if __name__ == "__main__":
    main()
