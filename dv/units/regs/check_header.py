#!/usr/bin/env python3
import argparse
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

NAME = r"[A-Z][A-Z0-9_]*"
WORD_NUMBERS = {"eight": 8, "twelve": 12, "sixteen": 16}


class CheckError(Exception):
    pass


# RST TABLES
def section_lines(lines, title):
    for index, line in enumerate(lines[:-1]):
        if line.strip() == title and re.fullmatch(r"[-=~]{3,}", lines[index + 1].strip()):
            end = len(lines)
            for later in range(index + 2, len(lines) - 1):
                if lines[later].strip() and re.fullmatch(r"[-=~]{3,}", lines[later + 1].strip()):
                    end = later
                    break
            return lines[index + 2:end]
    raise CheckError(f"interface specification: no section '{title}'")


def parse_list_table(lines, title, which=0):
    body = section_lines(lines, title)
    starts = [i for i, line in enumerate(body) if line.strip() == ".. list-table::"]
    if len(starts) <= which:
        raise CheckError(f"interface specification: section '{title}' has no table {which + 1}")
    rows = []
    index = starts[which] + 1
    while index < len(body) and (body[index].strip().startswith(":") or not body[index].strip()):
        index += 1
    for line in body[index:]:
        if not line.strip():
            if rows:
                break
            continue
        row_start = re.match(r"^   \* - ?(.*)$", line)
        cell_start = re.match(r"^     - ?(.*)$", line)
        continued = re.match(r"^       (\S.*)$", line)
        if row_start:
            rows.append([row_start.group(1).strip()])
        elif cell_start and rows:
            rows[-1].append(cell_start.group(1).strip())
        elif continued and rows:
            rows[-1][-1] = (rows[-1][-1] + " " + continued.group(1).strip()).strip()
        else:
            raise CheckError(f"interface specification, table of '{title}': unparsed line {line!r}")
    if len(rows) < 2:
        raise CheckError(f"interface specification, table of '{title}': no rows")
    width = len(rows[0])
    for row in rows:
        if len(row) != width:
            raise CheckError(f"interface specification, table of '{title}': row {row!r} has "
                             f"{len(row)} cells, the header {width}")
    return rows[0], rows[1:]


def split_top(text):
    items, depth, current = [], 0, ""
    for char in text:
        if char == "(":
            depth += 1
        elif char == ")":
            depth -= 1
        if char == "," and depth == 0:
            items.append(current.strip())
            current = ""
        else:
            current += char
    if current.strip():
        items.append(current.strip())
    return items


def parse_fields(text):
    fields = []
    for item in split_top(text):
        match = re.match(r"^\[(\d+)(?::(\d+))?\]\s*(.*)$", item)
        if not match:
            continue
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        rest = match.group(3)
        named = re.match(rf"^({NAME})(?:\s*\(.*\))?(?:\.\s.*|:.*)?$", rest)
        fields.append({"name": named.group(1) if named else None, "high": high, "low": low})
    return fields


def byte_range(text):
    match = re.fullmatch(r"(\d+)(?: to (\d+))?", text.strip())
    if not match:
        raise CheckError(f"interface specification: byte range {text!r} not understood")
    first = int(match.group(1))
    last = int(match.group(2)) if match.group(2) else first
    return first, last - first + 1


def parse_int(text):
    text = text.strip()
    return int(text, 16) if text.lower().startswith("0x") else int(text)


def read_spec(path):
    lines = Path(path).read_text().splitlines()
    text = "\n".join(lines)
    spec = {"registers": {}, "fields": {}, "alias": {}, "texts": {}, "resets": {}, "arrays": {},
            "values": {}}

    header, rows = parse_list_table(lines, "Registers")
    if header != ["Offset", "Name", "Access", "Reset", "Fields"]:
        raise CheckError(f"register table header {header!r} not understood")
    for offset_text, name_text, _access, reset_text, fields_text in rows:
        names = [name.strip() for name in name_text.split(",")]
        span = re.fullmatch(r"(0x[0-9A-F]+) to (0x[0-9A-F]+)", offset_text)
        if span and "64-bit counters" in fields_text:
            first, last = (int(value, 16) for value in span.groups())
            if last - first + 4 != 8 * len(names):
                raise CheckError(f"counters {names} do not fill {offset_text}")
            for number, name in enumerate(names):
                spec["registers"][name + "_LO"] = first + 8 * number
                spec["registers"][name + "_HI"] = first + 8 * number + 4
            continue
        # A row of numbered words, such as DRBG_SEED0 to DRBG_SEED11
        words = re.fullmatch(r"([A-Z][A-Z0-9_]*?)(\d+) to \1(\d+)", name_text)
        if span and words:
            first, last = (int(value, 16) for value in span.groups())
            low, high = int(words.group(2)), int(words.group(3))
            if last - first != 4 * (high - low):
                raise CheckError(f"register words {name_text!r} do not fill {offset_text}")
            spec["arrays"][words.group(1)] = (first, high - low + 1, fields_text)
            for number in range(low, high + 1):
                spec["registers"][f"{words.group(1)}{number}"] = first + 4 * (number - low)
            continue
        offsets = [parse_int(value) for value in offset_text.split(",")]
        if len(offsets) != len(names) or not all(re.fullmatch(NAME, name) for name in names):
            raise CheckError(f"register row {offset_text!r} / {name_text!r} not understood")
        for name, offset in zip(names, offsets):
            spec["registers"][name] = offset
            spec["texts"][name] = fields_text
            spec["fields"][name] = parse_fields(fields_text)
            if re.fullmatch(r"0x[0-9A-F]+|\d+", reset_text):
                spec["resets"][name] = parse_int(reset_text)
            values = re.search(rf"\] {NAME}: (.*)$", fields_text)
            if values:
                spec["values"][name] = {value_name: int(value) for value, value_name in
                                        re.findall(rf"(\d+) ({NAME})", values.group(1))}
            alias = re.fullmatch(rf"Same bits as ({NAME})", fields_text)
            if alias:
                spec["alias"][name] = alias.group(1)
        if names == ["ID"]:
            spec["id_value"] = parse_int(reset_text)

    _, rows = parse_list_table(lines, "Status")
    spec["status"] = {name: int(code) for code, name, _ in rows}

    header, rows = parse_list_table(lines, "Error log")
    spec["log"], spec["sticky"] = {}, {}
    for code, bit, event, _info in rows:
        name = re.match(rf"^({NAME})", event)
        if not name:
            raise CheckError(f"error-log row {event!r} names no event")
        spec["sticky"][name.group(1)] = int(bit)
        if "not logged" not in event:
            spec["log"][name.group(1)] = int(code)

    header, rows = parse_list_table(lines, "Descriptor")
    spec["structs"] = {"Descriptor": [(field, *byte_range(bytes_)) for bytes_, field, _ in rows]}
    by_field = {field: meaning for _, field, meaning in rows}
    spec["opcodes"] = {name: int(code, 16)
                       for code, name in re.findall(rf"(0x[0-9A-F]+) ({NAME})", by_field["opcode"])}
    spec["kfmt"] = {name: int(code) for code, name in re.findall(rf"(\d+) ({NAME})", by_field["kfmt"])}
    if not spec["opcodes"] or not spec["kfmt"]:
        raise CheckError("descriptor table: no opcodes or key formats found")
    dst = re.search(r"slot, (\d+) to (\d+)", by_field["dst_slot"])
    if not dst:
        raise CheckError("descriptor table: DST slot range not found")
    spec["dst_slots"] = int(dst.group(2)) - int(dst.group(1)) + 1
    for title in ("Completion", "Pair record", "Batch record"):
        _, rows = parse_list_table(lines, title)
        spec["structs"][title] = [(field, *byte_range(bytes_)) for bytes_, field, _ in rows]

    facts = {
        "ring_entries": r"submission ring has (\d+) entries of (\d+) bytes and the completion "
                        r"ring (\d+) entries of (\d+) bytes",
        "log_depth": r"error log holds (\d+) entries",
        "const_words": r"each as (\w+) 32-bit writes",
        "const_entries": r"constant table has (\d+) entries",
        "version": r"BUILD\.VERSION_MAJOR reads (\d+) and BUILD\.VERSION_MINOR reads (\d+)",
        "const_g2_part": r"G2 part \(entries (\d+) to (\d+)",
        "const_g1_part": r"G1 part \(entries (\d+) to (\d+)",
    }
    for key, pattern in facts.items():
        match = re.search(pattern, " ".join(text.split()))
        if not match:
            raise CheckError(f"interface specification: no sentence for {key} ({pattern})")
        spec[key] = [WORD_NUMBERS[value] if value in WORD_NUMBERS else int(value)
                     for value in match.groups()]
    return spec


# C HEADER
C_TYPES = {"uint8_t": 1, "uint16_t": 2, "uint32_t": 4, "uint64_t": 8}


def c_value(expression):
    python = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]\b", r"\1", expression)
    python = python.replace("(uint32_t)", "")
    if not re.fullmatch(r"[0-9A-Fa-fx\s()<>|&~+\-]*", python):
        raise CheckError(f"header value {expression!r} not understood")
    return eval(python, {"__builtins__": {}}) & 0xFFFFFFFF


def read_header(path):
    header = {"defines": {}, "functions": {}, "structs": {}, "asserts": []}
    lines = Path(path).read_text().splitlines()
    struct_name, offset, pending = None, 0, None
    for number, line in enumerate(lines, 1):
        where = f"{path}:{number}"
        stripped = line.strip()
        if pending is not None:
            pending[1].append(stripped.rstrip("\\").strip())
            if not stripped.endswith("\\"):
                header["functions"][pending[0]] = pending
                pending = None
            continue
        if struct_name is not None:
            member = re.fullmatch(r"(uint\d+_t)\s+(\w+)(?:\[(\d+)\])?;", stripped)
            if member:
                size = C_TYPES[member.group(1)]
                if offset % size:
                    raise CheckError(f"{where}: member {member.group(2)} would be padded")
                count = int(member.group(3) or 1)
                header["structs"][struct_name].append((member.group(2), offset, size * count))
                offset += size * count
            elif stripped == "};":
                struct_name = None
            else:
                raise CheckError(f"{where}: unparsed line {line!r}")
            continue
        if not stripped or re.fullmatch(r"/\*.*\*/", stripped):
            continue
        if stripped in ("#ifndef HBV_REGS_H", "#define HBV_REGS_H", "#endif",
                        "#include <stdint.h>"):
            continue
        define = re.fullmatch(r"#define\s+(HBV_\w+)\s+(.+)", stripped)
        function = re.fullmatch(r"#define\s+(HBV_\w+)\(([\w\s,]+)\)\s*(.*)", stripped)
        struct = re.fullmatch(r"struct\s+(\w+)\s*\{", stripped)
        static = re.fullmatch(r"_Static_assert\(sizeof\(struct (\w+)\) == (\d+), \"[^\"]*\"\);",
                              stripped)
        if function:
            arguments = [argument.strip() for argument in function.group(2).split(",")]
            body = function.group(3)
            entry = (function.group(1), [body.rstrip("\\").strip()], arguments)
            if body.endswith("\\"):
                pending = entry
            else:
                header["functions"][function.group(1)] = entry
        elif define:
            if define.group(1) in header["defines"]:
                raise CheckError(f"{where}: {define.group(1)} defined twice")
            header["defines"][define.group(1)] = (c_value(define.group(2)), where)
        elif struct:
            struct_name, offset = struct.group(1), 0
            header["structs"][struct_name] = []
        elif static:
            header["asserts"].append((static.group(1), int(static.group(2))))
        else:
            raise CheckError(f"{where}: unparsed line {line!r}")
    if struct_name is not None or pending is not None:
        raise CheckError(f"{path}: ends inside a struct or a macro")
    return header


def c_function(header, name):
    if name not in header["functions"]:
        raise CheckError(f"header: no macro {name}")
    _, body, arguments = header["functions"][name]
    expression = " ".join(body)
    for define, (value, _) in header["defines"].items():
        expression = re.sub(rf"\b{define}\b", str(value), expression)
    for argument in arguments:
        expression = re.sub(rf"\b{argument}\b", f"({{{argument}}})", expression)

    def call(**values):
        return c_value(expression.format(**{key: str(value) for key, value in values.items()}))
    return call


# RTL
def read_rtl(root):
    package = (root / "rtl/pkg/hbv_pkg.sv").read_text()
    csr = (root / "rtl/csr/hbv_csr.sv").read_text()
    rtl = {"registers": {}}

    def camel_to_upper(text):
        return re.sub(r"(?<!^)(?=[A-Z])", "_", text).upper()

    for name, value in re.findall(r"localparam logic \[11:0\] Reg(\w+) = 12'h([0-9a-fA-F]+);", csr):
        rtl["registers"][camel_to_upper(name)] = int(value, 16)
    params = {name: int(value) for name, value in
              re.findall(r"localparam int unsigned (\w+) = (\d+);", package)}
    rtl["params"] = params
    rtl["id_value"] = int(re.search(r"IdValue = 32'h([0-9a-fA-F_]+);", csr).group(1).replace("_", ""), 16)
    rtl["log_depth"] = int(re.search(r"LogDepth = (\d+);", csr).group(1))
    rtl["sticky"] = {name: int(bit) for name, bit in
                     re.findall(r"localparam int unsigned St([A-Z]\w*) = (\d+);", csr)}
    rtl["status"] = {name: int(code) for name, code in re.findall(r"\bST_(\w+)\s*= 4'd(\d+)", package)}
    rtl["opcodes"] = {name: int(code, 16) for name, code in
                      re.findall(r"\bOPC_(\w+)\s*= 8'h([0-9a-fA-F]+)", package)}
    rtl["kfmt"] = {name: int(code) for name, code in
                   re.findall(r"\bKFMT_(\w+) = 8'd(\d+);", package)}
    rtl["drbg_ops"] = {name: int(code) for name, code in
                       re.findall(r"\bDRBG_OP_(\w+)\s*= 2'd(\d+)", package)}
    rtl["log"] = {name: int(code, 16) for name, code in
                  re.findall(r"\bLOG_(\w+) = 8'h([0-9a-fA-F]+);", package)}
    rtl["base_align"] = {ring: 2 ** int(low) for low, ring in
                         re.findall(r"logic\s+\[AXI_ADDR_W-1:(\d+)\]\s+(sq|cq)_base_q;", csr)}
    build = re.search(r"RegBuild:\s*read_data\s*=\s*\{(.*?)\};", csr, re.DOTALL)
    rtl["build_fields"] = [part.strip() for part in build.group(1).split(",")] if build else []
    for key, found in rtl.items():
        if not found:
            raise CheckError(f"RTL: nothing found for {key}")
    return rtl


# Sticky bits of the register block by the name of their error-log event
RTL_STICKY_EVENTS = {
    "Unlock": "UNLOCK_REFUSED",
    "ConstWrite": "CONST_WRITE_REFUSED",
    "DstCommit": "DST_COMMIT_REFUSED",
    "Fetch": "SQ_FETCH_ERROR",
    "CplWrite": "CQ_WRITE_ERROR",
    "Overflow": "ERRLOG_OVERFLOW",
    "AbortTag": "ABORT_UNKNOWN_TAG",
    "DrbgRefused": "DRBG_REFUSED",
    "DrbgReseed": "DRBG_RESEED_REQUIRED",
    "DrbgSelftest": "DRBG_SELFTEST_FAILED",
}

# Header structures and the specification tables that give their layout
STRUCT_TABLES = {"hbv_desc": "Descriptor", "hbv_cpl": "Completion", "hbv_pair_rec": "Pair record",
                 "hbv_batch_rec": "Batch record"}


def field_mask(field):
    return (1 << (field["high"] - field["low"] + 1)) - 1


class Checker:
    def __init__(self, spec, header, rtl):
        self.spec, self.header, self.rtl = spec, header, rtl
        self.errors, self.checked, self.used = [], 0, set()

    def expect(self, label, found, wanted):
        self.checked += 1
        if found != wanted:
            self.errors.append(f"{label}: {found!r}, expected {wanted!r}")

    def define(self, name):
        self.used.add(name)
        if name not in self.header["defines"]:
            self.errors.append(f"header: {name} missing")
            return None
        return self.header["defines"][name][0]

    def field_of(self, register, name):
        fields = self.spec["fields"].get(self.spec["alias"].get(register, register), [])
        matches = [field for field in fields if field["name"] == name]
        return matches[0] if len(matches) == 1 else None

    def run(self):
        spec, header, rtl = self.spec, self.header, self.rtl

        # Offsets
        # The RTL names the first of a row of numbered words only.
        later_words = {f"{base}{number}" for base, (_, count, _) in spec["arrays"].items()
                       for number in range(1, count)}
        for register, offset in spec["registers"].items():
            self.expect(f"header HBV_{register}", self.define(f"HBV_{register}"), offset)
            if not register.startswith("PERF_") and register not in later_words:
                self.expect(f"RTL offset of {register}", rtl["registers"].get(register), offset)
        counters = {name: offset for name, offset in spec["registers"].items()
                    if name.startswith("PERF_") and name.endswith("_LO")}
        self.expect("RTL counter base", rtl["registers"].get("PERF_BASE"), min(counters.values()))
        for name in rtl["registers"]:
            if name != "PERF_BASE" and name not in spec["registers"]:
                self.errors.append(f"RTL register {name} is not in the register table")

        # Register fields
        # A one-bit field is a bit define, a wider one a mask (and a shift where it does not
        # start at bit 0) or a macro that extracts it from a register value.
        prefixes = {register: [register] for register in spec["registers"]}
        prefixes["IRQ_STATUS"].append("IRQ")
        extractors = set()
        for register, fields in spec["fields"].items():
            for field in fields:
                if field["name"] is None:
                    continue
                bases = [f"HBV_{prefix}_{field['name']}" for prefix in prefixes[register]]
                covered = False
                for base in bases:
                    if field["high"] == field["low"] and base in header["defines"]:
                        self.expect(f"header {base}", self.define(base), 1 << field["low"])
                        covered = True
                    if field["high"] != field["low"] and f"{base}_MASK" in header["defines"]:
                        self.expect(f"header {base}_MASK", self.define(f"{base}_MASK"),
                                    field_mask(field))
                        if field["low"] or f"{base}_SHIFT" in header["defines"]:
                            self.expect(f"header {base}_SHIFT", self.define(f"{base}_SHIFT"),
                                        field["low"])
                        covered = True
                    if field["high"] != field["low"] and base in header["functions"]:
                        extractors.add(base)
                        for sample in (0x9ABCDEF1, 0x6543210E, 0xFFFFFFFF):
                            self.expect(f"header {base}({sample:#x})",
                                        c_function(header, base)(**{header["functions"][base][2][0]: sample}),
                                        (sample >> field["low"]) & field_mask(field))
                        covered = True
                if not covered:
                    self.errors.append(f"header: no define for {register}.{field['name']} "
                                       f"(looked for {', '.join(bases)})")
        for name in header["defines"]:
            mask = re.fullmatch(r"HBV_(\w+?)_MASK", name)
            if mask and mask.group(1) in spec["registers"] and name not in self.used:
                fields = spec["fields"][mask.group(1)]
                if len(fields) != 1 or fields[0]["name"] is not None:
                    self.errors.append(f"header {name}: register has no single unnamed field")
                else:
                    self.expect(f"header {name}", self.define(name), field_mask(fields[0]))
                    if fields[0]["low"]:
                        self.errors.append(f"header {name}: field does not start at bit 0")

        # Reset values and field values
        for name, (_, where) in header["defines"].items():
            reset = re.fullmatch(r"HBV_(\w+)_RESET", name)
            if reset:
                self.expect(f"header {name}", self.define(name), spec["resets"].get(reset.group(1)))
        for register, values in spec["values"].items():
            for value_name, value in values.items():
                self.expect(f"header HBV_{register}_{value_name}",
                            self.define(f"HBV_{register}_{value_name}"), value)

        # DRBG
        # The seed row gives the word count, and its text the entropy words. The command values
        # are those of the DRBG command type, with 0 for no command.
        seed_first, seed_count, seed_text = spec["arrays"].get("DRBG_SEED", (None, None, ""))
        entropy = re.search(r"entropy input in words (\d+) to (\d+)", seed_text)
        entropy_words = int(entropy.group(2)) - int(entropy.group(1)) + 1 if entropy else None
        self.expect("header HBV_DRBG_SEED_WORDS", self.define("HBV_DRBG_SEED_WORDS"), seed_count)
        self.expect("RTL DRBG_SEED_WORDS", rtl["params"].get("DRBG_SEED_WORDS"), seed_count)
        self.expect("header HBV_DRBG_ENTROPY_WORDS", self.define("HBV_DRBG_ENTROPY_WORDS"),
                    entropy_words)
        self.expect("RTL DRBG_ENTROPY_WORDS", rtl["params"].get("DRBG_ENTROPY_WORDS"), entropy_words)
        self.expect("RTL DRBG_SEED0 offset", rtl["registers"].get("DRBG_SEED0"), seed_first)
        commands = dict(spec["values"].get("DRBG_CTRL", {}), NONE=0)
        self.expect("RTL DRBG commands", rtl["drbg_ops"], commands)

        # Register value composers
        count, timer = self.field_of("IRQ_COALESCE", "COUNT"), self.field_of("IRQ_COALESCE", "TIMER")
        if count is None or timer is None:
            self.errors.append("register table: IRQ_COALESCE has no COUNT or TIMER field")
        else:
            for count_value, timer_value in ((0x1A5, 0x12345), (0, 0xFFFF), (0xFF, 0)):
                self.expect(f"header HBV_IRQ_COALESCE_VALUE({count_value:#x}, {timer_value:#x})",
                            c_function(header, "HBV_IRQ_COALESCE_VALUE")(count=count_value,
                                                                          timer=timer_value),
                            ((timer_value & field_mask(timer)) << timer["low"]) |
                            ((count_value & field_mask(count)) << count["low"]))
        for name in sorted(set(header["functions"]) - extractors - {"HBV_IRQ_COALESCE_VALUE"}):
            self.errors.append(f"header macro {name} has no check")

        # Identification and sizes
        self.expect("header HBV_ID_VALUE", self.define("HBV_ID_VALUE"), spec["id_value"])
        self.expect("RTL ID value", rtl["id_value"], spec["id_value"])
        sq_entries, sq_bytes, cq_entries, cq_bytes = spec["ring_entries"]
        params = rtl["params"]
        self.expect("specification, ring sizes", sq_entries, cq_entries)
        self.expect("header HBV_RING_ENTRIES", self.define("HBV_RING_ENTRIES"), sq_entries)
        self.expect("RTL RING_ENTRIES", params["RING_ENTRIES"], sq_entries)
        self.expect("RTL DESC_BYTES", params["DESC_BYTES"], sq_bytes)
        self.expect("RTL CPL_BYTES", params["CPL_BYTES"], cq_bytes)
        index_masks = {field_mask(self.spec["fields"][name][0])
                       for name in ("SQ_HEAD", "SQ_TAIL", "CQ_TAIL", "CQ_HEAD")}
        self.expect("specification, ring index fields", len(index_masks), 1)
        self.expect("header HBV_RING_INDEX_MASK", self.define("HBV_RING_INDEX_MASK"), min(index_masks))
        self.expect("RTL RING_IDX_W", (1 << params["RING_IDX_W"]) - 1, min(index_masks))
        self.expect("specification, ring index width", min(index_masks), sq_entries - 1)
        for ring, register in (("sq", "SQ_BASE_LO"), ("cq", "CQ_BASE_LO")):
            align = re.search(r"(\d+)-byte aligned", " ".join(
                row for row in self.base_text(register)))
            wanted = int(align.group(1)) if align else None
            self.expect(f"header HBV_{ring.upper()}_BASE_ALIGN",
                        self.define(f"HBV_{ring.upper()}_BASE_ALIGN"), wanted)
            self.expect(f"RTL {ring}_base_q alignment", rtl["base_align"].get(ring), wanted)
        self.expect("header HBV_ERRLOG_DEPTH", self.define("HBV_ERRLOG_DEPTH"), spec["log_depth"][0])
        self.expect("RTL LogDepth", rtl["log_depth"], spec["log_depth"][0])
        index = re.search(r"(\d+) to (\d+)", " ".join(self.base_text("CONST_INDEX")))
        first, last = (int(value) for value in index.groups()) if index else (None, None)
        self.expect("header HBV_CONST_LOADED_FIRST", self.define("HBV_CONST_LOADED_FIRST"), first)
        self.expect("header HBV_CONST_LOADED_LAST", self.define("HBV_CONST_LOADED_LAST"), last)
        self.expect("RTL CONST_LOADED_BASE", params["CONST_LOADED_BASE"], first)
        self.expect("RTL NUM_CONSTS", params["NUM_CONSTS"], spec["const_entries"][0])
        self.expect("specification, last loaded entry", last, spec["const_entries"][0] - 1)
        self.expect("RTL CONST_W", (1 << params["CONST_W"]) - 1,
                    field_mask(self.spec["fields"]["CONST_INDEX"][0]))
        for part in ("G2", "G1"):
            part_first, part_last = spec[f"const_{part.lower()}_part"]
            for end, value in (("FIRST", part_first), ("LAST", part_last)):
                self.expect(f"header HBV_CONST_{part}_{end}", self.define(f"HBV_CONST_{part}_{end}"),
                            value)
                self.expect(f"RTL CONST_{part}_{end}", params.get(f"CONST_{part}_{end}"), value)
            self.expect(f"specification, {part} part within the loaded entries",
                        first is not None and first <= part_first <= part_last <= last, True)
        self.expect("header HBV_CONST_WORDS", self.define("HBV_CONST_WORDS"), spec["const_words"][0])
        self.expect("RTL FP_W / AXIL_DATA_W", params["FP_W"] // params["AXIL_DATA_W"],
                    spec["const_words"][0])
        self.expect("header HBV_DST_SLOTS", self.define("HBV_DST_SLOTS"), spec["dst_slots"])
        self.expect("RTL DST_SLOTS", params["DST_SLOTS"], spec["dst_slots"])
        length = re.search(r"(\d+) to (\d+)", " ".join(self.base_text("DST_STAGE_LEN")))
        self.expect("header HBV_DST_MAX_BYTES", self.define("HBV_DST_MAX_BYTES"),
                    int(length.group(2)) if length else None)
        self.expect("RTL DST_MAX_BYTES", params["DST_MAX_BYTES"],
                    int(length.group(2)) if length else None)

        # Version
        # The register block builds BUILD from the package constants, most significant part first.
        major, minor = spec["version"]
        self.expect("header HBV_VERSION_MAJOR", self.define("HBV_VERSION_MAJOR"), major)
        self.expect("header HBV_VERSION_MINOR", self.define("HBV_VERSION_MINOR"), minor)
        self.expect("RTL VERSION_MAJOR", params.get("VERSION_MAJOR"), major)
        self.expect("RTL VERSION_MINOR", params.get("VERSION_MINOR"), minor)
        for name, value in (("VERSION_MAJOR", major), ("VERSION_MINOR", minor)):
            field = self.field_of("BUILD", name)
            self.expect(f"specification, BUILD.{name} holds {value}",
                        field is not None and value <= field_mask(field), True)
        fields = [(self.field_of("BUILD", name) or {}).get("high") for name in
                  ("VERSION_MAJOR", "VERSION_MINOR")]
        self.expect("specification, BUILD.VERSION_MAJOR and VERSION_MINOR bits", fields, [31, 23])
        self.expect("RTL BUILD, upper parts", rtl["build_fields"][:2],
                    ["8'(VERSION_MAJOR)", "8'(VERSION_MINOR)"])

        # Codes
        for group, prefix, rtl_key in (("status", "HBV_ST_", "status"), ("opcodes", "HBV_OP_", "opcodes"),
                                       ("kfmt", "HBV_KFMT_", "kfmt"), ("log", "HBV_LOG_", "log")):
            for name, value in spec[group].items():
                self.expect(f"header {prefix}{name}", self.define(prefix + name), value)
                self.expect(f"RTL {rtl_key} {name}", rtl[rtl_key].get(name), value)
            for name in rtl[rtl_key]:
                if name not in spec[group]:
                    self.errors.append(f"RTL {rtl_key} {name} is not in the specification")
        for name, bit in spec["sticky"].items():
            self.expect(f"header HBV_STICKY_{name}", self.define(f"HBV_STICKY_{name}"), 1 << bit)
        rtl_sticky = {RTL_STICKY_EVENTS.get(name, name): bit for name, bit in rtl["sticky"].items()}
        for name, bit in spec["sticky"].items():
            self.expect(f"RTL sticky bit {name}", rtl_sticky.get(name), bit)

        # Structures
        for struct, table in STRUCT_TABLES.items():
            members = header["structs"].get(struct)
            if members is None:
                self.errors.append(f"header: struct {struct} missing")
                continue
            rows = spec["structs"][table]
            size = max(offset + length for _, offset, length in rows)
            covered = sorted((offset, length) for _, offset, length in rows)
            position = 0
            for offset, length in covered:
                self.expect(f"specification, {table} table bytes from {position}", offset, position)
                position = offset + length
            self.expect(f"header sizeof(struct {struct})", sum(length for *_, length in members), size)
            self.expect(f"header _Static_assert of {struct}",
                        dict(header["asserts"]).get(struct), size)
            named = {name: (offset, length) for name, offset, length in rows if name != "reserved"}
            for name, offset, length in members:
                if name.startswith("reserved"):
                    inside = any(row_offset <= offset and offset + length <= row_offset + row_length
                                 for row_name, row_offset, row_length in rows if row_name == "reserved")
                    self.expect(f"header {struct}.{name} at byte {offset} reserved", inside, True)
                else:
                    self.expect(f"header {struct}.{name} bytes", (offset, length), named.pop(name, None))
            for name in named:
                self.errors.append(f"header struct {struct} has no member {name}")

        # Every define accounted for
        for name, (_, where) in header["defines"].items():
            if name not in self.used:
                self.errors.append(f"{where}: {name} is not checked against the specification")

    def base_text(self, register):
        return [self.spec["texts"].get(register, "")]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--cc", default="cc")
    args = parser.parse_args()
    root = Path(args.root)
    spec_path = root / "doc/interface.rst"
    header_path = root / "sw/hbv_regs.h"
    try:
        spec = read_spec(spec_path)
        header = read_header(header_path)
        rtl = read_rtl(root)
        checker = Checker(spec, header, rtl)
        checker.run()
    except (CheckError, OSError, KeyError, AttributeError, ValueError) as error:
        print(f"FAIL register header check: {error}")
        return 1

    compiler = shutil.which(args.cc)
    if compiler is None:
        checker.errors.append(f"C compiler {args.cc} not found, so the header was not compiled")
    else:
        with tempfile.TemporaryDirectory() as folder:
            source = Path(folder) / "include.c"
            source.write_text(f'#include "{header_path.resolve()}"\n')
            result = subprocess.run([compiler, "-std=c11", "-Wall", "-Wextra", "-Werror", "-c",
                                     str(source), "-o", str(Path(folder) / "include.o")],
                                    capture_output=True, text=True)
            checker.checked += 1
            if result.returncode:
                checker.errors.append("header does not compile: " + result.stderr.strip())

    for error in checker.errors:
        print(f"ERROR {error}")
    status = "FAIL" if checker.errors else "PASS"
    print(f"{status} register header check: {checker.checked} comparisons, "
          f"{len(checker.errors)} errors")
    return 1 if checker.errors else 0


if __name__ == "__main__":
    sys.exit(main())
