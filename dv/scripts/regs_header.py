#!/usr/bin/env python3
"""Register header against the tables of the interface chapter."""

import argparse
import os
import pathlib
import re
import subprocess
import sys

# Doc field label (lower case, start of the text) to header symbol and how
# the header states the field: bit, extract (macro of a register value),
# construct (argument of a macro that builds a value), mask or align
REGISTER_FIELDS = {
    "CONFIG": [("m_max", "LM_CONFIG_M_MAX", "extract"), ("k_max", "LM_CONFIG_K_MAX", "extract"),
               ("queue depth", "LM_CONFIG_QUEUE_DEPTH", "extract"),
               ("max frequency blocks", "LM_CONFIG_MAX_FBLOCKS", "extract")],
    "CTRL": [("enable", "LM_CTRL_ENABLE", "bit")],
    "STATUS": [("jobs in the queue", "LM_STATUS_JOBS", "extract"), ("idle", "LM_STATUS_IDLE", "bit")],
    "DESC_BASE_LO": [("ring base", "LM_DESC_BASE_ALIGN", "align")],
    "CPL_BASE_LO": [("ring base", "LM_CPL_BASE_ALIGN", "align")],
    "DESC_SIZE": [("log2 of entries", "LM_RING_SIZE_MASK", "mask")],
    "CPL_SIZE": [("log2 of entries", "LM_RING_SIZE_MASK", "mask")],
    "DESC_HEAD": [("descriptors taken", "LM_RING_PTR_MASK", "mask")],
    "DESC_TAIL": [("doorbell", "LM_RING_PTR_MASK", "mask")],
    "CPL_HEAD": [("completions written", "LM_RING_PTR_MASK", "mask")],
    "CPL_TAIL": [("completions consumed", "LM_RING_PTR_MASK", "mask")],
    "IRQ_STATUS": [("complete", "LM_IRQ_COMPLETE", "bit"), ("error", "LM_IRQ_ERROR", "bit"),
                   ("tb_ready", "LM_IRQ_TB_READY", "bit")],
    "IRQ_ENABLE": [("complete", "LM_IRQ_COMPLETE", "bit"), ("error", "LM_IRQ_ERROR", "bit"),
                   ("tb_ready", "LM_IRQ_TB_READY", "bit")],
    "IRQ_COAL_COUNT": [("completions per interrupt", "LM_IRQ_COAL_COUNT_MASK", "mask")],
    "IRQ_COAL_TIMER": [("cycles", "LM_IRQ_COAL_TIMER_MASK", "mask")],
    "ABORT": [("job number", "LM_ABORT:jobnum", "construct"), ("go", "LM_ABORT_GO", "bit")],
    "PROGRESS": [("oldest job number", "LM_PROGRESS_JOB", "extract"), ("oldest job valid", "LM_PROGRESS_VALID", "bit"),
                 ("its first time block ready", "LM_PROGRESS_FIRST_TB", "bit"),
                 ("its time blocks ready", "LM_PROGRESS_TBS", "extract")],
}

# Reset values the header gives, and the limits that CONFIG reports
RESET_SYMBOLS = {"ID": "LM_ID_VALUE", "CONFIG": "LM_CONFIG_VALUE"}
CONFIG_LIMITS = {"m_max": "LM_M_MAX", "k_max": "LM_K_MAX", "queue depth": "LM_QUEUE_DEPTH",
                 "max frequency blocks": "LM_NFB_MAX"}

DESCRIPTOR_FIELDS = [("direction", "LM_DESC_CFG:dir", "cfg"), ("algorithm", "LM_DESC_CFG:alg", "cfg"),
                     ("m, antennas", "LM_DESC_CFG:m", "cfg"), ("k, layers", "LM_DESC_CFG:k", "cfg"),
                     ("nb,", "LM_DESC_CFG:nb", "cfg"), ("nsc,", "LM_DESC_SHAPE:nsc", "shape"),
                     ("nsym,", "LM_DESC_SHAPE:nsym", "shape"), ("nt,", "LM_DESC_SHAPE:nt", "shape"),
                     ("noise variance", None, "noise_var"), ("regularization term", None, "reg_term"),
                     ("output shift", None, "out_shift"), ("h base address [31:0]", None, "h_base_lo"),
                     ("h base address [39:32]", None, "h_base_hi"), ("h block stride", None, "h_stride"),
                     ("record base address [31:0]", None, "rec_base_lo"),
                     ("record base address [39:32]", None, "rec_base_hi"), ("cookie", None, "cookie")]

COMPLETION_FIELDS = [("job number", "LM_CPL_JOBNUM", "status"), ("status code", "LM_CPL_CODE", "status"),
                     ("status flags", "LM_CPL_FLAGS", "status"), ("ring index", None, "ring_index"),
                     ("cookie", None, "cookie")]

RECORD_FIELDS = [("16 fp32 values", "value"), ("dead layer mask", "dead_mask"), ("weak layer mask", "weak_mask"),
                 ("retries", "retries"), ("[0] failed", "flags"), ("normalization exponent", "s"),
                 ("job number", "jobnum"), ("time block", "t"), ("frequency block", "f"), ("0", "reserved")]
RECORD_FLAGS = {"failed": "LM_REC_FAILED", "dma error": "LM_REC_DMA_ERR", "downlink": "LM_REC_DOWNLINK"}

# Descriptor enumerations as the field text gives them
ENUMS = {"direction": {"uplink": "LM_DIR_UL", "downlink": "LM_DIR_DL"},
         "algorithm": {"mmse": "LM_ALG_MMSE", "zf": "LM_ALG_ZF", "rzf": "LM_ALG_RZF"}}

LIMIT_RULES = [(r"nb outside 1 to (\d+)", "LM_NB_MAX"), (r"nt outside 1 to (\d+)", "LM_NT_MAX"),
               (r"nsym outside 1 to (\d+)", "LM_NSYM_MAX"), (r"more than (\d+)\s+frequency blocks", "LM_NFB_MAX"),
               (r"M not a multiple of 8 in 8 to (\d+)", "LM_M_MAX"), (r"K outside 1 to (\d+)", "LM_K_MAX")]


class Check:
    def __init__(self):
        self.mismatches = []
        self.count = 0

    def equal(self, what, doc, header):
        self.count += 1
        if doc == header:
            return
        self.mismatches.append(f"{what}: interface chapter {doc}, header {header}")

    def fail(self, what):
        self.count += 1
        self.mismatches.append(what)


# Interface chapter

def simple_tables(lines):
    """Every reStructuredText simple table: (line number, header, rows of cell texts)."""
    tables = []
    i = 0
    while i < len(lines):
        rule = lines[i]
        if not re.fullmatch(r"=+( +=+)+ *", rule):
            i += 1
            continue
        spans = [(m.start(), m.end()) for m in re.finditer(r"=+", rule)]
        starts = [s for s, _ in spans]

        def cells(text):
            out = []
            for c, start in enumerate(starts):
                end = starts[c + 1] if c + 1 < len(starts) else len(text)
                out.append(text[start:end].strip() if start < len(text) else "")
            return out

        header = cells(lines[i + 1])
        j = i + 3
        rows = []
        while j < len(lines) and lines[j].strip() != rule.strip():
            if not lines[j].strip():
                j += 1
                continue
            row = cells(lines[j])
            if rows and not row[0]:
                for c, text in enumerate(row):
                    if text:
                        rows[-1][c] = (rows[-1][c] + " " + text).strip()
            else:
                rows.append(row)
            j += 1
        tables.append((i + 1, header, rows))
        i = j + 1
    return tables


def table_with(tables, first, second):
    for number, header, rows in tables:
        if header[0] == first and header[1] == second:
            return number, rows
    sys.exit(f"FAIL: no table with columns {first}, {second} in the interface chapter")


def bit_range(text):
    match = re.fullmatch(r"\[(\d+)(?::(\d+))?\]", text)
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) else high
    return high, low


def doc_fields(text):
    """[hi:lo] label pairs of a Fields cell, lower-case labels."""
    ring = re.match(r"ring base (\[\d+:\d+\])(?: in (\[\d+:\d+\]))?", text)
    if ring:
        high, low = bit_range(ring.group(2) or ring.group(1))
        return [("ring base", high, low)]
    fields = []
    for match in re.finditer(r"(\[\d+(?::\d+)?\])\s*([^,\[]*)", text):
        label = match.group(2).strip().lower()
        high, low = bit_range(match.group(1))
        fields.append((label, high, low))
    return fields


# Header, evaluated by the C compiler

def header_symbols(text):
    objects, functions = [], {}
    for match in re.finditer(r"^#define[ \t]+(LM_\w+)(\(([^)]*)\))?[ \t]*(.*)$", text, re.M):
        name, params, body = match.group(1), match.group(3), match.group(4)
        if params is not None:
            functions[name] = [p.strip() for p in params.split(",")]
        elif body.strip():
            objects.append(name)
    structs = {}
    for match in re.finditer(r"struct\s+(lm_\w+)\s*\{(.*?)\};", text, re.S):
        members = []
        for line in match.group(2).splitlines():
            member = re.match(r"\s*\w+\s+(\w+)(\[\d+\])?;\s*(?:/\*(.*)\*/)?", line)
            if member:
                members.append((member.group(1), (member.group(3) or "").strip()))
        structs[match.group(1)] = members
    enums = re.findall(r"\b(LM_(?:DIR|ALG|ST)_\w+)\s*=", text)
    return objects, functions, structs, enums


def evaluate(header, work, objects, functions, structs, enums):
    lines = ["#include <stddef.h>", "#include <stdio.h>", f'#include "{header.name}"', "",
             "static unsigned long long v(unsigned long long x) { return x; }", "", "int main(void) {"]
    for name in objects + enums:
        lines.append(f'  printf("value {name} %llu\\n", v({name}));')
    for name, params in functions.items():
        count = len(params)
        if name == "LM_REG_SAT_COUNT":
            for k in range(16):
                lines.append(f'  printf("index {name} {k} %llu\\n", v({name}({k})));')
            continue
        zeros = ", ".join(["0u"] * count)
        lines.append(f'  printf("zero {name} %llu\\n", v({name}({zeros})));')
        for i, param in enumerate(params):
            def call(value):
                args = ["0u"] * count
                args[i] = value
                return f"v({name}({', '.join(args)}))"
            lines.append(f'  printf("ones {name}:{param} %llu\\n", {call("0xFFFFFFFFu")});')
            for bit in range(32):
                lines.append(f'  printf("bit {name}:{param} {bit} %llu\\n", {call(f"(1u << {bit})")});')
    for struct, members in structs.items():
        lines.append(f'  printf("size {struct} %zu\\n", sizeof(struct {struct}));')
        for member, _ in members:
            lines.append(f'  printf("member {struct}.{member} %zu %zu\\n", offsetof(struct {struct}, {member}), '
                         f"sizeof(((struct {struct} *)0)->{member}));")
    lines += ["  return 0;", "}"]
    work.mkdir(parents=True, exist_ok=True)
    source = work / "regs_dump.c"
    binary = work / "regs_dump"
    source.write_text("\n".join(lines) + "\n")
    compiler = os.environ.get("CC", "cc")
    try:
        build = subprocess.run([compiler, "-std=c11", "-O0", "-Wall", "-Werror", f"-I{header.parent}", "-o",
                                str(binary), str(source)], capture_output=True, text=True)
    except OSError as error:
        sys.exit(f"FAIL: cannot run the C compiler {compiler}: {error}")
    if build.returncode:
        sys.exit(f"FAIL: the header does not compile with {compiler}:\n{build.stderr}")
    run = subprocess.run([str(binary)], capture_output=True, text=True, check=True)

    values, zero, ones, bits, index, sizes, members = {}, {}, {}, {}, {}, {}, {}
    for line in run.stdout.splitlines():
        kind, name, *rest = line.split()
        if kind == "value":
            values[name] = int(rest[0])
        elif kind == "zero":
            zero[name] = int(rest[0])
        elif kind == "ones":
            ones[name] = int(rest[0])
        elif kind == "bit":
            bits.setdefault(name, {})[int(rest[0])] = int(rest[1])
        elif kind == "index":
            index.setdefault(name, {})[int(rest[0])] = int(rest[1])
        elif kind == "size":
            sizes[name] = int(rest[0])
        elif kind == "member":
            members[name] = (int(rest[0]), int(rest[1]))
    return values, zero, ones, bits, index, sizes, members


def contiguous(mask):
    """(high, low) of a run of ones, or None."""
    if mask == 0:
        return None
    low = (mask & -mask).bit_length() - 1
    high = mask.bit_length() - 1
    return (high, low) if mask == ((1 << (high + 1)) - (1 << low)) else None


class Header:
    def __init__(self, evaluated):
        self.values, self.zero, self.ones, self.bits, self.index, self.sizes, self.members = evaluated

    def field(self, symbol, kind):
        """(high, low) that the header gives the field, or a text saying why not."""
        if kind == "bit":
            value = self.values.get(symbol)
            if value is None:
                return f"no {symbol}"
            if value == 0 or value & (value - 1):
                return f"{symbol} = {value:#x} is not one bit"
            bit = value.bit_length() - 1
            return (bit, bit)
        if kind == "mask":
            value = self.values.get(symbol)
            if value is None:
                return f"no {symbol}"
            run = contiguous(value)
            return run if run and run[1] == 0 else f"{symbol} = {value:#x} is not a low mask"
        if kind == "align":
            value = self.values.get(symbol)
            if value is None:
                return f"no {symbol}"
            if value == 0 or value & (value - 1):
                return f"{symbol} = {value} is not a power of two"
            return (31, value.bit_length() - 1)
        macro = symbol if ":" in symbol else symbol + ":v"
        name = macro.split(":")[0]
        sensitive = self.bits.get(macro)
        if sensitive is None:
            sensitive = self.bits.get(next((k for k in self.bits if k.split(":")[0] == name), ""), None)
            macro = next((k for k in self.bits if k.split(":")[0] == name), macro)
        if sensitive is None:
            return f"no {name}"
        base = self.zero[name]
        if kind == "extract":
            read = 0
            for bit, result in sensitive.items():
                if result != base:
                    read |= 1 << bit
            run = contiguous(read)
            if not run:
                return f"{name} reads bits {read:#x}, not one field"
            width = run[0] - run[1] + 1
            if self.ones[macro] - base != (1 << width) - 1:
                return f"{name} of all ones gives {self.ones[macro]:#x}, not a right-aligned field of {width} bits"
            return run
        taken = 0
        for bit, result in sensitive.items():
            if result != base:
                taken |= 1 << bit
        placed = self.ones[macro] & ~base
        run, width_run = contiguous(placed), contiguous(taken)
        if not run or not width_run or width_run[1] != 0:
            return f"{macro} places {placed:#x} from argument bits {taken:#x}"
        if run[0] - run[1] != width_run[0]:
            return f"{macro} takes {width_run[0] + 1} bits of its argument into {run[0] - run[1] + 1}"
        return run


# Checks

def fmt(field):
    if isinstance(field, str):
        return field
    return f"[{field[0]}]" if field[0] == field[1] else f"[{field[0]}:{field[1]}]"


def check_registers(check, tables, header, register_macros):
    number, rows = table_with(tables, "Offset", "Name")
    seen_macros = set()
    for row in rows:
        offset_text, name, access, reset_text, fields_text = row[:5]
        offset = int(offset_text, 16)
        if name.endswith("0..15"):
            base = name[:-5]
            step = int(re.search(r"\+ (\d+)k", fields_text).group(1))
            got = header.index.get(f"LM_REG_{base}")
            if got is None:
                check.fail(f"{name}: no LM_REG_{base}(k) in the header")
                continue
            seen_macros.add(f"LM_REG_{base}")
            for k in range(16):
                check.equal(f"offset of {base}{k}", hex(offset + step * k), hex(got[k]))
            continue
        symbol = f"LM_REG_{name}"
        seen_macros.add(symbol)
        if symbol not in header.values:
            check.fail(f"{name}: no {symbol} in the header")
            continue
        check.equal(f"offset of {name}", hex(offset), hex(header.values[symbol]))

        reset = int(reset_text, 0)
        if name in RESET_SYMBOLS:
            check.equal(f"reset value of {name}", hex(reset), hex(header.values.get(RESET_SYMBOLS[name], -1)))

        labelled = doc_fields(fields_text)
        if fields_text.lower() == "same bits":
            labelled = doc_fields(next(r[4] for r in rows if r[1] == "IRQ_STATUS"))
        for doc_label, symbol_name, kind in REGISTER_FIELDS.get(name, []):
            match = [f for f in labelled if f[0].startswith(doc_label)]
            if not match:
                check.fail(f"{name}: the interface chapter has no field '{doc_label}', which the header names "
                           f"{symbol_name}")
                continue
            _, high, low = match[0]
            got = header.field(symbol_name, kind)
            if kind == "align":
                high = 31
            check.equal(f"{name} field {doc_label} ({symbol_name})", fmt((high, low)), fmt(got))
            if name == "CONFIG" and doc_label in CONFIG_LIMITS:
                field_value = (reset >> low) & ((1 << (high - low + 1)) - 1)
                limit = CONFIG_LIMITS[doc_label]
                check.equal(f"CONFIG reset field {doc_label} and {limit}", field_value, header.values.get(limit))
        mapped = [label for label, _, _ in REGISTER_FIELDS.get(name, [])]
        for label, high, low in labelled:
            if label and not any(label.startswith(m) for m in mapped):
                print(f"note: {name} field '{label}' {fmt((high, low))} has no symbol in the header")
        if access not in ("RO", "RW", "WO", "W1C"):
            check.fail(f"{name}: access type '{access}' is not one the chapter defines")
    for symbol in sorted(register_macros - seen_macros):
        check.fail(f"{symbol}: in the header, no register at that name in the interface chapter")
    print(f"register table at line {number}: {len(rows)} rows")
    print("note: the header gives no access types, and reset values only for ID and CONFIG")


def word_of(header, struct, member):
    got = header.members.get(f"{struct}.{member}")
    return None if got is None else got[0] // 4


def comment_of(structs, struct, member):
    return next((c for m, c in structs.get(struct, []) if m == member), "")


def check_words(check, what, rows, fields, header, structs, struct):
    for label, symbol, member in fields:
        row = next((r for r in rows if r[2].lower().startswith(label)), None)
        if row is None:
            check.fail(f"{what}: no field '{label}' in the interface chapter")
            continue
        word, bits = int(row[0]), row[1]
        check.equal(f"{what} {label}: word", word, word_of(header, struct, member))
        high, low = bit_range(f"[{bits}]")
        if symbol:
            got = header.field(symbol, "construct" if ":" in symbol else "extract")
            check.equal(f"{what} {label} ({symbol})", fmt((high, low)), fmt(got))
            continue
        comment = comment_of(structs, struct, member)
        stated = re.search(r"\[(\d+):(\d+)\]", comment)
        if stated:
            check.equal(f"{what} {label}: bits in the comment of {member}", fmt((high, low)),
                        fmt((int(stated.group(1)), int(stated.group(2)))))
        elif (high, low) != (31, 0):
            print(f"note: {what} {label} is [{bits}] and the header comment of {member} gives no bits")
        stated_word = re.search(r"word (\d+)", comment)
        if stated_word:
            check.equal(f"{what} {label}: word in the comment of {member}", word, int(stated_word.group(1)))


def check_descriptor(check, tables, header, structs, text):
    number, rows = table_with(tables, "Word", "Bits")
    check_words(check, "descriptor", rows, DESCRIPTOR_FIELDS, header, structs, "lm_desc")
    size = re.search(r"A descriptor is (\d+) bytes", text)
    check.equal("descriptor size", int(size.group(1)), header.sizes.get("lm_desc"))
    for label, names in ENUMS.items():
        row = next(r for r in rows if r[2].lower().startswith(label))
        for value, name in re.findall(r"(\d+) (\w+)", row[2]):
            check.equal(f"descriptor {label} {name}", int(value), header.values.get(names[name.lower()]))
    for pattern, symbol in LIMIT_RULES:
        match = re.search(pattern, " ".join(text.split()))
        if not match:
            check.fail(f"the malformed rules give no limit for {symbol}")
            continue
        check.equal(f"limit {symbol}", int(match.group(1)), header.values.get(symbol))
    print(f"descriptor table at line {number}: {len(rows)} rows")


def check_completion(check, tables, header, structs, text):
    found = [(n, h, r) for n, h, r in tables if h[0] == "Word" and h[1] == "Bits"]
    if len(found) < 2:
        check.fail("no completion record table in the interface chapter")
        return
    number, _, rows = found[1]
    check_words(check, "completion", rows, COMPLETION_FIELDS, header, structs, "lm_cpl")
    size = re.search(r"A completion is (\d+) bytes", text)
    check.equal("completion size", int(size.group(1)), header.sizes.get("lm_cpl"))

    _, codes = table_with(tables, "Code", "Name")
    for code, name, _ in codes:
        check.equal(f"status code {name}", int(code), header.values.get(f"LM_ST_{name}"))
    _, flags = table_with(tables, "Flag", "Name")
    for flag, name, _ in flags:
        check.equal(f"status flag {name}", 1 << int(flag), header.values.get(f"LM_FLAG_{name}"))
    raising = re.search(r"flags include ([A-Z_]+), ([A-Z_]+) or ([A-Z_]+)", " ".join(text.split()))
    want = sum(header.values.get(f"LM_FLAG_{n}", 0) for n in raising.groups())
    check.equal("flags that raise IRQ_STATUS.ERROR", hex(want), hex(header.values.get("LM_FLAGS_ERROR", -1)))
    print(f"completion table at line {number}: {len(rows)} rows, {len(codes)} codes, {len(flags)} flags")


def check_record(check, tables, header, text):
    number, rows = table_with(tables, "Bytes", "Field")
    for label, member in RECORD_FIELDS:
        row = next((r for r in rows if r[1].lower().startswith(label)), None)
        if row is None:
            check.fail(f"block record: no field '{label}' in the interface chapter")
            continue
        first, _, last = row[0].partition("-")
        first, last = int(first), int(last or first)
        got = header.members.get(f"lm_rec.{member}")
        check.equal(f"block record {member}: bytes", f"{first}-{last}",
                    None if got is None else f"{got[0]}-{got[0] + got[1] - 1}")
        if member == "flags":
            for bit, name in re.findall(r"\[(\d+)\] ([a-z ]+?)(?:,|$)", row[1].lower()):
                check.equal(f"block record flag {name.strip()}", 1 << int(bit),
                            header.values.get(RECORD_FLAGS.get(name.strip(), "")))
    size = re.search(r"gets a (\d+)-byte record", " ".join(text.split()))
    check.equal("block record size", int(size.group(1)), header.sizes.get("lm_rec"))
    print(f"block record table at line {number}: {len(rows)} rows")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--doc", required=True)
    parser.add_argument("--header", required=True)
    parser.add_argument("--work", required=True)
    args = parser.parse_args()

    text = pathlib.Path(args.doc).read_text()
    lines = text.splitlines()
    tables = simple_tables(lines)
    header_path = pathlib.Path(args.header).resolve()
    objects, functions, structs, enums = header_symbols(header_path.read_text())
    header = Header(evaluate(header_path, pathlib.Path(args.work), objects, functions, structs, enums))
    register_macros = {n for n in objects + list(functions) if re.fullmatch(r"LM_REG_\w+", n)}

    check = Check()
    check_registers(check, tables, header, register_macros)
    check_descriptor(check, tables, header, structs, text)
    check_completion(check, tables, header, structs, text)
    check_record(check, tables, header, text)

    print(f"{check.count} comparisons, {len(check.mismatches)} mismatches")
    for mismatch in check.mismatches:
        print(f"MISMATCH {mismatch}")
    if check.mismatches:
        print(f"FAIL: {len(check.mismatches)} mismatches between the header and the interface chapter")
        return 1
    print(f"TEST PASSED {args.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
