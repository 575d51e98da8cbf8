#!/usr/bin/env python3
"""Microcode assembler: writes the ROM table (SystemVerilog) and its hex image."""

import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent

ROM_WORDS = 2048
BANKS = 4
TRAP_STRIDE = 16

UNITS = {
    "alu": 0, "branch": 1, "mul": 2, "div": 3, "load": 4, "store": 5,
    "amo": 6, "fpu": 7, "fdiv": 8, "vec": 9, "vload": 10, "vstore": 11,
    "csr": 12, "system": 13, "none": 14, "ucode": 15,
}
CLASSES = {"x": 1, "f": 2, "v": 3}
FIELDS = {"rd": 0, "rs1": 1, "rs2": 2, "rs3": 3}
SEQ = {"next": 0, "jump": 1, "end": 2, "serial": 3}
COUNT = {"once": 0, "nf": 1, "nr": 2}
IMM_NONE, IMM_WORD, IMM_CONTEXT, IMM_OFFSET = 0, 1, 2, 3
CONTEXT_WORDS = {"inst": 0, "cause": 1, "tval_lo": 2, "tval_hi": 3}
TRAP_PRIVS = {"m": 0, "s": 1}
TRAP_KINDS = {"exc": 0, "int": 1}


class AsmError(Exception):
    pass


def read_entries(pkg_path):
    text = pkg_path.read_text()
    entries = {}
    for name, value in re.findall(
            r"localparam\s+logic\s*\[UaddrW-1:0\]\s*(Uc\w+)\s*=\s*12'h([0-9a-fA-F]+)", text):
        entries[name] = int(value, 16)
    if "UcTrapBase" not in entries:
        raise AsmError(f"{pkg_path}: UcTrapBase not found")
    return entries


def number(token, equs):
    if token in equs:
        return equs[token]
    try:
        return int(token, 0)
    except ValueError as exc:
        raise AsmError(f"bad number '{token}'") from exc


def reg9(token):
    """9-bit selector {class, kind, code}."""
    if token == "-":
        return 0
    m = re.fullmatch(r"([xfv])\[(rd|rs1|rs2|rs3)(\+?)\]", token)
    if m:
        code = FIELDS[m.group(2)] | (4 if m.group(3) else 0)
        return (CLASSES[m.group(1)] << 7) | (1 << 6) | code
    m = re.fullmatch(r"t(\d+)", token)
    if m and int(m.group(1)) < 32:
        return (CLASSES["x"] << 7) | (32 + int(m.group(1)))
    m = re.fullmatch(r"([xfv])(\d+)", token)
    if m:
        index = int(m.group(2))
        limit = 64 if m.group(1) == "x" else 32
        if index < limit:
            return (CLASSES[m.group(1)] << 7) | index
    raise AsmError(f"bad register '{token}'")


def reg5(token):
    """5-bit selector {class, offset, field}, instruction fields only."""
    if token == "-":
        return 0
    m = re.fullmatch(r"([xfv])\[(rd|rs1|rs2|rs3)(\+?)\]", token)
    if not m:
        raise AsmError(f"rs3 takes an instruction field, not '{token}'")
    return (CLASSES[m.group(1)] << 3) | (4 if m.group(3) else 0) | FIELDS[m.group(2)]


def encode(fields):
    word = fields["unit"] << 60
    word |= fields["op"] << 52
    word |= fields["rd"] << 43
    word |= fields["rs1"] << 34
    word |= fields["rs2"] << 25
    word |= fields["rs3"] << 20
    word |= fields["seq"] << 18
    word |= fields["count"] << 16
    word |= fields["step"] << 14
    word |= fields["imm"] << 12
    word |= fields["value"] & 0xFFF
    return word


def expand_call(macros, number_, tokens, depth=0):
    if depth > 8:
        raise AsmError(f"line {number_}: macros nest too deep")
    params, body = macros[tokens[0]]
    if len(tokens) - 1 != len(params):
        raise AsmError(f"line {number_}: {tokens[0]} takes {len(params)} arguments")
    out = []
    for body_number, body_line in body:
        for name, arg in zip(params, tokens[1:]):
            body_line = re.sub(r"\\" + name + r"\b", arg, body_line)
        body_tokens = body_line.split()
        if body_tokens[0] in macros:
            out.extend(expand_call(macros, body_number, body_tokens, depth + 1))
        else:
            out.append((body_number, body_line))
    return out


def expand_macros(lines):
    macros = {}
    out = []
    current = None
    for number_, raw in lines:
        line = raw.split(";", 1)[0].strip()
        if not line:
            continue
        tokens = line.split()
        if tokens[0] == ".macro":
            current = (tokens[1], tokens[2:], [])
            continue
        if tokens[0] == ".endm":
            macros[current[0]] = (current[1], current[2])
            current = None
            continue
        if current is not None:
            current[2].append((number_, line))
            continue
        if tokens[0] in macros:
            out.extend(expand_call(macros, number_, tokens))
            continue
        out.append((number_, line))
    return out


def trap_index(tokens, number_):
    try:
        priv, kind, code = TRAP_PRIVS[tokens[1]], TRAP_KINDS[tokens[2]], int(tokens[3], 0)
    except (KeyError, IndexError, ValueError) as exc:
        raise AsmError(f"line {number_}: expected .trap m|s exc|int CODE") from exc
    if not 0 <= code <= 15:
        raise AsmError(f"line {number_}: trap code {code} is not 0 to 15")
    return (priv << 5) | (kind << 4) | code


def assemble(source, entries):
    lines = expand_macros(enumerate(source.splitlines(), 1))
    equs, ops = {}, {}
    labels = {}
    words = []  # (address, fields, jump label, line number)
    pc = 0
    for number_, line in lines:
        tokens = line.split()
        head = tokens[0]
        if head == ".op":
            ops[(tokens[1], tokens[2])] = number(tokens[3], equs)
        elif head == ".equ":
            equs[tokens[1]] = number(tokens[2], equs)
        elif head == ".org":
            pc = number(tokens[1], equs)
        elif head == ".entry":
            if tokens[1] not in entries:
                raise AsmError(f"line {number_}: {tokens[1]} is not in cfe_pkg")
            pc = entries[tokens[1]]
            labels[tokens[1]] = pc
        elif head == ".trap":
            pc = entries["UcTrapBase"] + TRAP_STRIDE * trap_index(tokens, number_)
        elif head.endswith(":"):
            labels[head[:-1]] = pc
        else:
            words.append((pc, parse_word(tokens, ops, equs, number_), number_))
            pc += 1
    image = [0] * ROM_WORDS
    used = {}
    for address, (fields, target), number_ in words:
        if address >= ROM_WORDS:
            raise AsmError(f"line {number_}: address {address:#x} is outside the ROM")
        if address in used:
            raise AsmError(f"line {number_}: address {address:#x} already used on line {used[address]}")
        used[address] = number_
        if target is not None:
            if target not in labels:
                raise AsmError(f"line {number_}: unknown label '{target}'")
            fields["value"] = labels[target]
        image[address] = encode(fields)
    return image


def parse_word(tokens, ops, equs, number_):
    if len(tokens) < 2 or tokens[0] not in UNITS:
        raise AsmError(f"line {number_}: expected UNIT OP")
    if (tokens[0], tokens[1]) not in ops:
        raise AsmError(f"line {number_}: no operation '{tokens[1]}' for unit {tokens[0]}")
    fields = {"unit": UNITS[tokens[0]], "op": ops[(tokens[0], tokens[1])],
              "rd": 0, "rs1": 0, "rs2": 0, "rs3": 0, "seq": SEQ["next"],
              "count": COUNT["once"], "step": 0, "imm": IMM_NONE, "value": 0}
    target = None
    rest = tokens[2:]
    i = 0
    try:
        while i < len(rest):
            token = rest[i]
            if token in ("next", "end", "serial"):
                fields["seq"] = SEQ[token]
            elif token == "jump":
                fields["seq"] = SEQ["jump"]
                target = rest[i + 1]
                i += 1
            elif "=" in token:
                key, value = token.split("=", 1)
                if key in ("rd", "rs1", "rs2"):
                    fields[key] = reg9(value)
                elif key == "rs3":
                    fields[key] = reg5(value)
                elif key == "count":
                    fields["count"] = COUNT[value]
                elif key == "step":
                    fields["step"] = number(value, equs)
                    if not 0 <= fields["step"] <= 3:
                        raise AsmError("step must be 0 to 3")
                elif key == "imm":
                    if value == "none":
                        fields["imm"] = IMM_NONE
                    elif value in CONTEXT_WORDS:
                        fields["imm"] = IMM_CONTEXT
                        fields["value"] = CONTEXT_WORDS[value]
                    elif value == "offset":
                        fields["imm"] = IMM_OFFSET
                    else:
                        imm = number(value, equs)
                        if not -2048 <= imm <= 4095:
                            raise AsmError(f"immediate {imm} does not fit 12 bits")
                        fields["imm"] = IMM_WORD
                        fields["value"] = imm & 0xFFF
                else:
                    raise AsmError(f"unknown key '{key}'")
            else:
                raise AsmError(f"unexpected '{token}'")
            i += 1
    except (AsmError, KeyError, IndexError) as exc:
        raise AsmError(f"line {number_}: {exc}") from exc
    if target is not None and fields["imm"] in (IMM_WORD, IMM_CONTEXT):
        raise AsmError(f"line {number_}: a jump word holds its target in VALUE, so its imm can be "
                       "none or offset only")
    return fields, target


def write_sv(image, path, source_name):
    rows = ROM_WORDS // BANKS
    out = [f"// Generated by ucode/ucasm.py from {source_name}; do not edit.",
           "module cfe_ucode_rom",
           "  import cfe_ucode_pkg::*;",
           "(",
           "    input  logic [UcBanks-1:0][RomRowW-1:0] row_i,",
           "    output logic [UcBanks-1:0][ UwordW-1:0] word_o",
           ");",
           ""]
    for bank in range(BANKS):
        out.append(f"  // BANK {bank}")
        out.append("  always_comb begin")
        out.append(f"    unique case (row_i[{bank}])")
        for row in range(rows):
            word = image[row * BANKS + bank]
            if word:
                label = f"9'd{row}:"
                out.append(f"      {label:<9}word_o[{bank}] = 64'h{word:016x};")
        out.append(f"      default: word_o[{bank}] = '0;")
        out.append("    endcase")
        out.append("  end")
        out.append("")
    out.append("endmodule")
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("\n".join(out) + "\n")


def write_hex(image, path):
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("".join(f"{word:016x}\n" for word in image))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--src", default=str(ROOT / "ucode" / "cfe_microcode.uasm"))
    parser.add_argument("--pkg", default=str(ROOT / "rtl" / "pkg" / "cfe_pkg.sv"))
    parser.add_argument("--sv", default=str(ROOT / "rtl" / "ucode" / "cfe_ucode_rom.sv"))
    parser.add_argument("--hex", default=str(ROOT / "build" / "ucode" / "rom.hex"))
    parser.add_argument("--no-sv", action="store_true", help="write only the hex image")
    args = parser.parse_args()
    src = pathlib.Path(args.src)
    try:
        image = assemble(src.read_text(), read_entries(pathlib.Path(args.pkg)))
    except AsmError as exc:
        sys.exit(f"{src}: {exc}")
    if not args.no_sv:
        write_sv(image, pathlib.Path(args.sv), "ucode/" + src.name)
    write_hex(image, pathlib.Path(args.hex))


if __name__ == "__main__":
    main()
