#!/usr/bin/env python3
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
DOC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "bnc_regs.h"
RTL = ROOT / "rtl"

errors = []


def fail(message):
    errors.append(message)


def read(path):
    try:
        return path.read_text()
    except OSError as error:
        fail(f"cannot read {path.relative_to(ROOT)}: {error.strerror}")
        return ""


def find(pattern, text, what, flags=re.S):
    match = re.search(pattern, text, flags)
    if not match:
        fail(f"RTL: {what} not found as written")
    return match


# constants and widths

def sv_int(expr, params):
    expr = re.sub(r"\d*'([bdh])([0-9a-fA-F_]+)",
                  lambda m: str(int(m[2].replace("_", ""), {"b": 2, "d": 10, "h": 16}[m[1]])), expr)
    expr = re.sub(r"\b\w+'\(", "(", expr).replace("'0", "0").replace("/", "//")
    expr = re.sub(r"\b[A-Za-z_]\w*\b", lambda m: str(sv_int(params[m[0]], params)) if m[0] in params else m[0], expr)
    return int(eval(expr, {"__builtins__": {}}))


def sv_params(text):
    return dict(re.findall(r"localparam\s+(?:int|logic(?:\s*\[[^\]]*\])?|\w+)\s+(\w+)\s*=\s*([^;]+);", text))


def sv_types(text):
    types = {}
    for width, name in re.findall(r"typedef\s+logic(?:\s+signed)?\s*\[([^\]]+)\]\s*(\w+);", text):
        types[name] = ("vector", width)
    for width, body, name in re.findall(r"typedef\s+enum\s+logic\s*\[([^\]]+)\]\s*\{(.*?)\}\s*(\w+);", text, re.S):
        types[name] = ("vector", width)
        types[name + ".values"] = dict(re.findall(r"(\w+)\s*=\s*([^,\s]+)", body))
    for body, name in re.findall(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+);", text, re.S):
        types[name] = ("struct", {m[2]: (m[0], m[1]) for m in DECL.findall(body)})
    return types


DECL = re.compile(r"^\s*(?:input|output)?\s*(logic(?:\s+signed)?|\w+_[te])\s*((?:\[[^\]]*\]\s*)*)(\w+)\s*[,;]?\s*$",
                  re.M)


class Module:
    def __init__(self, path, shared):
        self.text = read(RTL / path)
        self.params = {**shared.params, **sv_params(self.text)} if shared else sv_params(self.text)
        self.types = {**shared.types, **sv_types(self.text)} if shared else sv_types(self.text)
        for key, values in self.types.items():
            if key.endswith(".values"):
                self.params.update(values)
        self.decls = {m[2]: (m[0], m[1]) for m in DECL.findall(self.text)}
        self.decls.update({name: (kind, "") for kind, name in re.findall(r"\((\w+_t) (\w+)\)", self.text)})

    def value(self, expr):
        return sv_int(expr, self.params)

    def dims(self, text):
        return [self.value(f"({a}) - ({b}) + 1") for a, b in re.findall(r"\[([^:\]]+):([^\]]+)\]", text)]

    def type_width(self, kind):
        if kind.startswith("logic"):
            return 1
        entry = self.types[kind]
        if entry[0] == "vector":
            return self.value(f"{entry[1].split(':')[0]} + 1")
        return sum(self.decl_width(*member) for member in entry[1].values())

    def decl_width(self, kind, dims):
        width = self.type_width(kind)
        for size in self.dims(dims):
            width *= size
        return width

    def width(self, expr):
        expr = expr.strip()
        cast = re.fullmatch(r"(\w+)'\((.*)\)", expr, re.S)
        if cast:
            return self.width(cast[2]) if not cast[1].isdigit() and not cast[1] in self.params else self.value(cast[1])
        literal = re.fullmatch(r"(\d+)'[bdh][0-9a-fA-F_]+", expr)
        if literal:
            return int(literal[1])
        if expr.startswith("{"):
            return sum(self.width(item) for item in split_top(expr[1:-1]))
        head = re.match(r"\w+", expr)
        if head[0] in self.params:
            return 32
        kind, dims = self.decls[head[0]]
        dims = self.dims(dims)
        rest = expr[head.end():]
        while rest:
            if rest[0] == ".":
                member = re.match(r"\.(\w+)", rest)
                kind, member_dims = self.types[kind][1][member[1]]
                dims = self.dims(member_dims)
                rest = rest[member.end():]
                continue
            select = re.match(r"\[([^\]]+)\]", rest)
            rest = rest[select.end():]
            if "+:" in select[1]:
                return self.value(select[1].split("+:")[1])
            if ":" in select[1]:
                high, low = select[1].split(":")
                return self.value(f"({high}) - ({low}) + 1")
            if dims:
                dims = dims[1:]
            else:
                return 1
        width = self.type_width(kind)
        for size in dims:
            width *= size
        return width

    def reset_of(self, target):
        blocks = "".join(re.findall(r"if \(!(?:i_)?rst_n\) begin(.*?)end else", self.text, re.S))
        base = re.match(r"\w+", target)[0]
        member = re.search(r"\.(\w+)$", target)
        if member:
            found = re.search(rf"\b{base}\[\w+\]\.{member[1]}\s*<=\s*([^;]+);", blocks)
            if found:
                return self.value(found[1])
        found = re.search(rf"\b{base}(?:\[\w+\])?\s*<=\s*([^;]+);", blocks)
        return self.value(found[1]) if found else None


def split_top(text):
    items, depth, start = [], 0, 0
    for index, char in enumerate(text):
        depth += char in "([{"
        depth -= char in ")]}"
        if char == "," and depth == 0:
            items.append(text[start:index])
            start = index + 1
    return [item.strip() for item in items + [text[start:]]]


def segments(module, target_select, expr):
    if target_select:
        return [(*select_range(module, target_select), expr)]
    expr = expr.strip()
    cast = re.fullmatch(r"\d+'\((.*)\)", expr, re.S)
    items = split_top(expr[1:-1]) if expr.startswith("{") else [cast[1] if cast else expr]
    result, position = [], sum(module.width(item) for item in items)
    for item in items:
        width = module.width(item)
        position -= width
        if not re.fullmatch(r"\d+'[bdh][0-9a-fA-F_]+", item):
            result.append((position + width - 1, position, item))
    return result


def select_range(module, select):
    select = select.strip("[]")
    if "+:" in select:
        low, width = select.split("+:")
        return module.value(low) + module.value(width) - 1, module.value(low)
    high, low = (select.split(":") + [select])[:2]
    return module.value(high), module.value(low)


def bit_set(ranges):
    return {bit for high, low in ranges for bit in range(low, high + 1)}


def item_name(item):
    return re.sub(r"\[[^\]]*\]", "", item).split(".")[-1].upper()


# document tables

def rst_tables(text):
    lines, tables, section = text.splitlines(), [], None
    for index, line in enumerate(lines):
        if index + 1 < len(lines) and line.strip() and re.fullmatch(r"([=~-])\1+", lines[index + 1]):
            section = line.strip()
        if not line.startswith(".. list-table::"):
            continue
        rows = []
        for row_line in lines[index + 1:]:
            if row_line.strip() and not row_line.startswith("   "):
                break
            if row_line.startswith("   * -"):
                rows.append([row_line[6:].strip()])
            elif row_line.startswith("     -"):
                rows[-1].append(row_line[6:].strip())
            elif row_line.startswith("       ") and rows:
                rows[-1][-1] += " " + row_line.strip()
        tables.append((section, rows))
    return tables


def table(tables, section, header):
    found = [rows[1:] for name, rows in tables if name == section and rows and rows[0] == header]
    if len(found) != 1:
        fail(f"doc: {len(found)} tables with columns {', '.join(header)} under {section}, expected 1")
        return []
    for row in found[0]:
        if len(row) != len(header):
            fail(f"doc: row {row[0]!r} under {section} has {len(row)} cells, expected {len(header)}")
    return [row for row in found[0] if len(row) == len(header)]


FIELD = re.compile(r"(?:^|, )\[(\d+)(?::(\d+))?\] ([^\s,]+)")


def cell_fields(cell, default):
    matches = list(FIELD.finditer(cell))
    fields = []
    for index, match in enumerate(matches):
        token = match[3]
        name = token if re.fullmatch(r"[A-Z][A-Z0-9_]*", token) else default
        end = matches[index + 1].start() if index + 1 < len(matches) else len(cell)
        fields.append((name, int(match[1]), int(match[2] or match[1]), cell[match.start():end]))
    return fields


def doc_number(text):
    text = text.strip()
    return None if not text else int(text, 0) if re.fullmatch(r"0x[0-9A-Fa-f]+|\d+", text) else text


def word_list(text, prefix=""):
    text = text.removeprefix(prefix).strip()
    span = re.fullmatch(r"(\d+) to (\d+)", text)
    return list(range(int(span[1]), int(span[2]) + 1)) if span else [int(text)] if text.isdigit() else None


def doc_layout(rows, section, container):
    fields = set()
    for word_cell, bits, text in rows:
        words = word_list(word_cell.replace("header", ""))
        if word_cell == "circulant n":
            words = [None]
        if words is None:
            fail(f"doc: {section} word {word_cell!r} not understood")
            continue
        if not bits and text.startswith("reserved"):
            continue
        name = re.match(r"[A-Z][A-Z0-9_]*\b", text)
        bit_match = re.fullmatch(r"\[(\d+)(?::(\d+))?\]", bits)
        if not name or not bit_match:
            fail(f"doc: {section} row {word_cell} {bits} {text[:30]!r} has no [high:low] bits and NAME")
            continue
        for word in words:
            fields.add((container(word), name[0], int(bit_match[1]), int(bit_match[2] or bit_match[1])))
    return fields


# header

def header_macros(text):
    macros = {}
    for name, arguments, body in re.findall(r"^#define\s+(BNC_\w+)(?:\(([^)]*)\))?[ \t]+(.*?)\s*(?:/\*.*\*/)?$",
                                            text, re.M):
        macros[name] = ([a.strip() for a in arguments.split(",")] if arguments else [], body)
    return macros


def header_value(macros, name, *arguments):
    parameters, body = macros[name]
    if len(parameters) != len(arguments):
        raise KeyError(name)
    for parameter, argument in zip(parameters, arguments):
        body = re.sub(rf"\b{parameter}\b", str(argument), body)
    body = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", body)
    body = re.sub(r"\bBNC_\w+\b", lambda m: str(header_value(macros, m[0])), body)
    return int(eval(body, {"__builtins__": {}}))


# rtl views

def rtl_registers(pkg, host, frame):
    words = {m[0]: m[1] for m in re.findall(r"localparam word_t WORD_(\w+) = word_t'\(REG_(\w+) >> 2\);", host.text)}
    mapped_block = find(r"function automatic logic is_mapped.*?case \(word\)(.*?):\s*return 1'b1;", host.text,
                        "is_mapped case")
    mapped = re.findall(r"WORD_(\w+)", mapped_block[1]) if mapped_block else []
    arrays = dict(re.findall(r"word < WORD_(\w+) \+ word_t'\((\w+)\)", host.text))
    read_block = find(r"case \(read_word_r\)(.*?)\n    endcase", host.text, "read multiplexer")
    read_text = read_block[1] if read_block else ""
    arms = dict(re.findall(r"^      (WORD_\w+|default):(.*?)(?=^      (?:WORD_\w+|default):|\Z)", read_text,
                           re.S | re.M))
    write_block = find(r"else if \(write_reg\) begin\s*case \(write_word_r\)(.*?)endcase", host.text, "write case")
    write_arms = {m[0]: m[2] for m in re.findall(r"WORD_(\w+): (\w+) <= (write_data_r(?:\[[^\]]*\])?);",
                                                 write_block[1] if write_block else "")}
    strobes = dict((m[1], m[0]) for m in re.findall(r"assign (\w+) = write_reg && write_word_r == WORD_(\w+);",
                                                     host.text))
    writable = set(write_arms) | set(strobes) | set(re.findall(r"write_reg && write_word_r == WORD_(\w+)\b(?! \+)",
                                                               host.text))
    loops = re.findall(r"for \(int word = 0; word < (\w+); word\+\+\) begin\s*\w+\[word\] = "
                       r"write_reg && write_word_r == WORD_(\w+) \+ word_t'\(word\);", host.text)
    clear_all = {m[0] for m in re.findall(r"write_word_r == WORD_(\w+)\) begin\s*(\w+) <= \(\2 & ~write_data_r",
                                          host.text)}
    clear_bits = re.findall(r"for \(int bit_index = (\w+); bit_index < (\w+); bit_index\+\+\) begin\s*"
                            r"if \(write_reg && write_word_r == WORD_(\w+) && write_data_r\[bit_index\]\)", host.text)
    for count, base in loops:
        first = pkg.value("REG_" + base)
        writable |= {name for name in words.values() if 0 <= pkg.value("REG_" + name) - first < 4 * host.value(count)}
    cfg_fields = {int(m[1]): [] for m in re.finditer(r"CFG(\d)_MASK = ", frame.text)}
    for name, word, high, low in re.findall(r"pending\.(\w+) = (?:\w+'\()?cfg_words_r\[(\d)\]\[(\d+):(\d+)\]",
                                            frame.text):
        cfg_fields.setdefault(int(word), []).append((name.upper(), int(high), int(low)))
    registers = {}
    for word_name, reg_name in words.items():
        if word_name != reg_name:
            continue
        offset = pkg.value("REG_" + reg_name)
        arm = arms.get("WORD_" + reg_name)
        entry = {"offset": offset, "fields": set(), "names": {}, "reset": None, "w1c": set()}
        if reg_name not in mapped and reg_name not in arrays:
            fail(f"RTL: {reg_name} has a word address but is_mapped does not decode it")
        if reg_name in arrays:
            count = host.value(arrays[reg_name])
            stored = next((host.value(n) for n, base in loops if base == reg_name), 0)
            readable = host.value(next(iter(re.findall(rf"read_word_r < WORD_{reg_name} \+ word_t'\((\w+)\)",
                                                       host.text)), "0"))
            for index in range(count):
                registers[f"{reg_name}{index}"] = {
                    "offset": offset + 4 * index, "fields": {(31, 0)} if index < readable else set(), "names": {},
                    "w1c": set(), "access": ("RW" if index < stored else "RO") if index < readable else "reserved",
                    "reset": 0 if index < stored or index >= readable else None}
            continue
        written = writable_bits(host, reg_name, write_arms, strobes)
        if reg_name.startswith("FRAME_CFG"):
            word = int(reg_name[-1])
            entry["fields"] = {(high, low) for _, high, low in cfg_fields.get(word, [])}
            entry["names"] = {(high, low): name for name, high, low in cfg_fields.get(word, [])}
            mask = frame.value(frame.params[f"CFG{word}_MASK"])
            if mask != sum(((1 << (high - low + 1)) - 1) << low for high, low in entry["fields"]):
                fail(f"RTL: FRAME_CFG{word} keeps bits 0x{mask:08X} but decodes other fields")
            written, entry["reset"] = entry["fields"], trace_reset(host, frame, "cfg_words")
            readable = True
        elif arm is not None:
            readable, traced = True, []
            for select, expr in re.findall(r"read_data(\[[^\]]*\])?\s*=\s*([^;]+);", arm):
                for high, low, item in segments(host, select, expr):
                    bits = re.fullmatch(r"\[?(\w+)_BITS-1:0\]?", select or "")
                    if bits:
                        for name in [n for n in host.params if n.startswith(bits[1] + "_") and n != bits[1] + "_BITS"]:
                            bit = host.value(name)
                            entry["fields"].add((bit, bit))
                            entry["names"][(bit, bit)] = name[len(bits[1]) + 1:]
                    else:
                        entry["fields"].add((high, low))
                    traced.append((low, item))
            entry["reset"] = compose_reset(host, frame, traced)
        else:
            readable = False
            entry["fields"] = written
        if readable and reg_name in write_arms and bit_set(written) != bit_set(entry["fields"]):
            fail(f"RTL: {reg_name} writes bits {sorted(written)} but reads bits {sorted(entry['fields'])}")
        if reg_name in clear_all:
            entry["access"] = "W1C"
        elif any(reg == reg_name for _, _, reg in clear_bits):
            first, last = next((host.value(a), host.value(b)) for a, b, reg in clear_bits if reg == reg_name)
            entry["access"], entry["w1c"] = "RO, W1C", set(range(first, last))
        elif readable and reg_name in writable:
            entry["access"] = "RW"
        else:
            entry["access"] = "RO" if readable else "WO" if reg_name in writable else "reserved"
        if arm is not None and re.fullmatch(r"\s*read_data = (\w+);\s*", arm) and \
                re.fullmatch(r"\s*read_data = (\w+);\s*", arm)[1] in pkg.params:
            entry["reset"] = pkg.value(re.fullmatch(r"\s*read_data = (\w+);\s*", arm)[1])
        registers[reg_name] = entry
    blocks = {}
    for name in ("USER", "SLOT_DROPS", "CODE"):
        first = re.search(rf"localparam word_t WORD_{name}_FIRST = (.*?);", host.text)
        last = re.search(rf"localparam word_t WORD_{name}_LAST = (.*?);", host.text)
        if not first or not last:
            fail(f"RTL: WORD_{name}_FIRST or WORD_{name}_LAST not found")
            continue
        low = host.value(first[1].replace("word_t'", ""))
        high = host.value(last[1].replace("word_t'", "").replace(f"WORD_{name}_FIRST", str(low)))
        blocks[name] = (4 * low, 4 * high)
    return registers, blocks


def writable_bits(host, reg_name, write_arms, strobes):
    if reg_name in write_arms:
        select = write_arms[reg_name][len("write_data_r"):]
        return {select_range(host, select) if select else (31, 0)}
    strobe = strobes.get(reg_name)
    if not strobe:
        return set()
    bits = set()
    for body in re.findall(rf"if \({strobe}\) begin(.*?)end", host.text, re.S):
        bits |= {(int(high), int(low or high)) for high, low in re.findall(r"write_data_r\[(\d+)(?::(\d+))?\]", body)}
    for module, ports in re.findall(r"\n  (bnc_\w+)(?: #\(.*?\))? u_\w+ \((.*?)\n  \);", host.text, re.S):
        port = re.search(rf"\.(\w+)\s*\({strobe}\)", ports)
        data = re.search(r"\.(\w+)\s*\(write_data_r\)", ports)
        if port and data:
            text = read(RTL / "control" / f"{module}.sv")
            for body in re.findall(rf"if \({port[1]}\) begin(.*?)end", text, re.S):
                selects = re.findall(rf"{data[1]}\[(\d+)(?::(\d+))?\]", body)
                bits |= {(int(high), int(low or high)) for high, low in selects}
    return bits


def trace_reset(host, frame, signal):
    base = re.match(r"\w+", signal)[0]
    value = host.reset_of(signal)
    if value is not None:
        return value
    for module, ports in re.findall(r"\n  (bnc_\w+)(?: #\(.*?\))? u_\w+ \((.*?)\n  \);", host.text, re.S):
        port = re.search(rf"\.(o_\w+)\s*\({base}\)", ports)
        if port:
            path = next(RTL.rglob(f"{module}.sv"), None)
            if path is None:
                return None
            unit = frame if module == "bnc_host_frame" else Module(path.relative_to(RTL), frame)
            source = re.search(rf"assign {port[1]} = (\w+);", unit.text)
            return unit.reset_of(source[1]) if source else None
    return None


def compose_reset(host, frame, traced):
    value = 0
    for low, item in traced:
        if item in host.params:
            value |= host.value(item) << low
            continue
        if not re.fullmatch(r"[\w.]+(\[\w+\])?", item):
            return None
        part = trace_reset(host, frame, item)
        if part is None:
            return None
        value |= part << low
    return value


def rtl_users(users):
    words = {name: users.value(value) for name, value in re.findall(r"localparam int WORD_(\w+) = (\d+);", users.text)}
    read_block = find(r"case \(rd_word\)(.*?)endcase", users.text, "user table read back")
    arms = dict(re.findall(r"(3'\(WORD_\w+\)|default): o_rd_data = (.*?);", read_block[1] if read_block else "", re.S))
    write_block = find(r"end else if \(i_write\) begin\s*case \(word\)(.*?)endcase", users.text, "user table writes")
    write_arms = dict(re.findall(r"3'\(WORD_(\w+)\): (.*?)(?=\n\s+3'\(|\n\s+default)", write_block[1], re.S)
                      ) if write_block else {}
    clears = set(re.findall(r"i_write && word == 3'\(WORD_(\w+)\)", users.text))
    result = {}
    for name, index in words.items():
        arm = arms.get(f"3'(WORD_{name})")
        if arm is None:
            rest = [n for n in words if f"3'(WORD_{n})" not in arms]
            arm = arms.get("default") if rest == [name] else None
        if arm is None:
            fail(f"RTL: user word {name} is not read back")
            continue
        entry = {"name": name, "fields": set(), "counts": {}, "reset": 0}
        for high, low, item in segments(users, None, arm):
            entry["fields"].add((high, low))
            entry["counts"][(high, low)] = counted_fields(users, item)
            reset = users.reset_of(re.sub(r"\[\w+\]", "", item) if "." not in item else
                                   re.sub(r"\[(rd_user)\]", "", item.split("[")[0]) + "." + item.split(".")[-1])
            if reset is None:
                fail(f"RTL: no reset found for user word {name} item {item}")
            else:
                entry["reset"] |= reset << low
        entry["access"] = "WC" if name in clears else "RW" if name in write_arms else "RO"
        if name in write_arms:
            written = set()
            for select in re.findall(r"i_wdata(?:\[([^\]]+)\])?", write_arms[name]):
                written.add(select_range(users, select) if select else (31, 0))
            if bit_set(written) != bit_set(entry["fields"]):
                fail(f"RTL: user word {name} writes bits {sorted(written)} but reads bits {sorted(entry['fields'])}")
        result[4 * index] = entry
    slot = find(r"assign o_rd_slot_drops = (.*?);", users.text, "slot-drop read back")
    if slot:
        high, low, item = segments(users, None, slot[1])[0]
        access = "WC" if re.search(r"if \(i_slot_drops_write && i_slot_drops_user", users.text) else "RO"
        result["slot"] = {"name": "SLOT_DROPS", "fields": {(high, low)}, "access": access,
                          "counts": {(high, low): counted_fields(users, item)},
                          "reset": users.reset_of(re.sub(r"\[.*", "", item))}
    return result


def counted_fields(users, item):
    counter = re.sub(r"\[.*", "", item)
    add = re.search(rf"{counter}\[index\] <= saturate_add\({counter}\[index\], (\w+)\);", users.text)
    source = add and re.search(rf"assign {add[1]} = i_compl \?(.*?): '0;", users.text, re.S)
    return {name.upper() for name in re.findall(r"i_compl_data\.(\w+)", source[1])} if source else set()


def rtl_completion(control):
    body = find(r"function automatic logic \[COMPL_WORDS-1:0\]\[31:0\] compl_to_words(.*?)endfunction",
                control.text, "compl_to_words")
    fields = set()
    for word, select, expr in re.findall(r"words\[(\d+)\](\[[^\]]+\])?\s*=\s*([^;]+);", body[1] if body else ""):
        for high, low, item in segments(control, select, expr):
            fields.add((f"COMPL{word}", item_name(item), high, low))
    return fields


RTL_NAMES = {"E_LEN": "E"}


def rtl_descriptor(control):
    body = find(r"function automatic job_desc_t desc_from_words(.*?)endfunction", control.text, "desc_from_words")
    text = body[1] if body else ""
    loops = dict(re.findall(r"for \(int (\w+) = 0; \1 < (\w+); \1\+\+\)", text))
    fields = set()
    for target, expr in re.findall(r"desc\.([\w\[\].]+)\s*=\s*([^;]+);", text):
        name = RTL_NAMES.get(item_name(target), item_name(target))
        variable = next((v for v in loops if f"[{v}]" in target), None)
        for value in range(control.value(loops[variable])) if variable else [0]:
            items = split_top(expr.strip()[1:-1]) if expr.strip().startswith("{") else [expr]
            for item in items:
                part = re.search(r"words\[([^\]]+)\](?:\[(\d+)(?::(\d+))?\])?", item)
                if not part:
                    fail(f"RTL: descriptor field {name} read from {item!r} not understood")
                    continue
                word = sv_int(part[1].replace(variable, str(value)) if variable else part[1], {})
                high = int(part[2]) if part[2] else 31
                fields.add((f"DESC{word}", name, high, int(part[3] or high) if part[2] else 0))
    return fields


def rtl_code(shadow):
    fields = set()
    for name, word, high, low in re.findall(r"o_codes\[code\]\.(\w+) = header_r\[code\]\[(\d+)\]\[(\d+):(\d+)\];",
                                            shadow.text):
        if name != "valid":
            fields.add((f"CODE_H{word}", name.upper(), int(high), int(low)))
    k0 = find(r"for \(int rv = 0; rv < (\d+); rv\+\+\) begin\s*"
              r"if \(\w+'\(check_header_r\[([^\]]+)\]\[([^\]]+)\+:(\w+)\]\)", shadow.text, "K0 checks")
    if k0:
        for rv in range(int(k0[1])):
            word = sv_int(k0[2].replace("rv", str(rv)), {})
            low = sv_int(k0[3].replace("rv", str(rv)), {})
            fields.add((f"CODE_H{word}", f"K0_RV{rv}", low + shadow.value(k0[4]) - 1, low))
    for name, high, low in re.findall(r"assign (\w+) = i_wdata\[(\d+):(\d+)\];", shadow.text):
        fields.add(("CODE_CIRC", name.upper(), int(high), int(low)))
    return fields


def enum_values(module, name):
    values = module.types.get(name + ".values")
    if not values:
        fail(f"RTL: enumeration {name} not found")
        return {}
    return {key: module.value(value) for key, value in values.items()}


# document views

def doc_registers(tables):
    registers, blocks = {}, {}
    for offset, name, access, reset, cell in table(tables, "Register map", ["Offset", "Name", "Access", "Reset",
                                                                             "Fields"]):
        offsets = [int(value, 16) for value in re.findall(r"0x[0-9A-Fa-f]+", offset)]
        if not re.fullmatch(r"0x[0-9A-F]{4}( to 0x[0-9A-F]{4})?", offset):
            fail(f"doc: register map offset {offset!r} not understood")
            continue
        if name[0].islower():
            blocks[name] = (offsets[0], offsets[-1])
            continue
        span = re.fullmatch(r"([A-Z_]+?)(\d+) to \1(\d+)", name)
        names = [f"{span[1]}{index}" for index in range(int(span[2]), int(span[3]) + 1)] if span else [name]
        if offsets[0] + 4 * (len(names) - 1) != offsets[-1]:
            fail(f"doc: {name} spans {offset}, which is not one word per register")
        for index, register in enumerate(names):
            registers[register] = {"offset": offsets[0] + 4 * index, "access": access, "reset": doc_number(reset),
                                   "cell": cell, "fields": cell_fields(cell, register)}
    return registers, blocks


def doc_users(tables):
    users = {}
    for offset, name, access, reset, cell in table(tables, "User table", ["Offset", "Name", "Access", "Reset",
                                                                           "Fields"]):
        relative = re.fullmatch(r"\+(0x[0-9A-F]{2})", offset)
        slot = re.fullmatch(r"0x0600 \+ u x 4", offset)
        if not relative and not slot:
            fail(f"doc: user table offset {offset!r} not understood")
            continue
        users[int(relative[1], 16) if relative else "slot"] = {
            "name": name, "access": access, "reset": doc_number(reset), "fields": cell_fields(cell, name)}
    return users


def positions(fields):
    return {(high, low) for _, high, low, _ in fields} if fields else {(31, 0)}


# checks

def compare_registers(doc, rtl, doc_blocks, rtl_blocks):
    if not doc or not rtl:
        fail(f"registers: none read from the {'doc' if not doc else 'RTL'}")
    for name in sorted(set(doc) | set(rtl), key=lambda n: (doc.get(n) or rtl.get(n))["offset"]):
        if name not in rtl:
            fail(f"register {name}: in the doc at 0x{doc[name]['offset']:04X}, not decoded by the RTL")
            continue
        if name not in doc:
            fail(f"register {name}: decoded by the RTL at 0x{rtl[name]['offset']:04X}, not in the doc")
            continue
        stated, built = doc[name], rtl[name]
        if stated["offset"] != built["offset"]:
            fail(f"register {name}: offset 0x{stated['offset']:04X} in the doc, 0x{built['offset']:04X} in the RTL")
        reserved = stated["cell"].startswith("reserved")
        access = "reserved" if reserved else stated["access"]
        if access != built["access"]:
            fail(f"register {name}: access {access} in the doc, {built['access']} in the RTL")
        if reserved:
            expected = set()
        elif stated["access"] == "WO" and not stated["fields"]:
            expected = set()
        else:
            expected = positions(stated["fields"])
        if expected != built["fields"]:
            fail(f"register {name}: bits {fmt(expected)} in the doc, {fmt(built['fields'])} in the RTL")
        for field, high, low, text in stated["fields"]:
            rtl_name = built["names"].get((high, low))
            if rtl_name and rtl_name != field:
                fail(f"register {name}: bits {fmt({(high, low)})} are {field} in the doc, {rtl_name} in the RTL")
            if built["w1c"]:
                kind = "W1C" if high in built["w1c"] else "RO"
                if f"({kind})" not in text:
                    fail(f"register {name}.{field}: the doc does not mark it ({kind}) as the RTL clears it")
        if stated["access"] == "WO":
            if stated["reset"] is not None:
                fail(f"register {name}: WO register with a reset value in the doc")
        elif built["reset"] is None:
            untraced.append(name)
        elif stated["reset"] != built["reset"]:
            fail(f"register {name}: reset {hexed(stated['reset'])} in the doc, {hexed(built['reset'])} in the RTL")
    names = {"user table": "USER", "user slot drops": "SLOT_DROPS", "code table": "CODE"}
    for doc_name, rtl_name in names.items():
        if doc_blocks.get(doc_name) != rtl_blocks.get(rtl_name):
            fail(f"register block {doc_name}: {doc_blocks.get(doc_name)} in the doc, "
                 f"{rtl_blocks.get(rtl_name)} in the RTL")
    for extra in set(doc_blocks) - set(names):
        fail(f"register block {extra}: in the doc, not known to the RTL")


def compare_users(doc, rtl, completion_names):
    if not doc or not rtl:
        fail(f"user table: no words read from the {'doc' if not doc else 'RTL'}")
    for offset in sorted(set(doc) | set(rtl), key=str):
        label = f"user word {offset if offset == 'slot' else f'+0x{offset:02X}'}"
        if offset not in rtl or offset not in doc:
            fail(f"{label}: {'missing from the RTL' if offset not in rtl else 'missing from the doc'}")
            continue
        stated, built = doc[offset], rtl[offset]
        if stated["access"] != built["access"]:
            fail(f"{label} {stated['name']}: access {stated['access']} in the doc, {built['access']} in the RTL")
        if positions(stated["fields"]) != built["fields"]:
            fail(f"{label} {stated['name']}: bits {fmt(positions(stated['fields']))} in the doc, "
                 f"{fmt(built['fields'])} in the RTL")
        if stated["reset"] != built["reset"]:
            fail(f"{label} {stated['name']}: reset {hexed(stated['reset'])} in the doc, "
                 f"{hexed(built['reset'])} in the RTL")
        for field, high, low, text in stated["fields"] if completion_names else []:
            counted = built["counts"].get((high, low), set())
            named = set(re.findall(r"\b[A-Z][A-Z0-9_]+\b", text)) & completion_names
            if named != counted:
                fail(f"{label} {stated['name']}.{field}: adds {sorted(named)} in the doc, {sorted(counted)} in the RTL")


def compare_layout(what, doc, rtl):
    if not doc or not rtl:
        fail(f"{what}: no fields read from the {'doc' if not doc else 'RTL'}")
    for container, name, high, low in sorted(doc - rtl, key=str):
        other = [field for field in rtl if field[1] == name and field[0] == container]
        where = f"bits {fmt({other[0][2:]})}" if other else "nothing"
        fail(f"{what} {container}.{name}: bits {fmt({(high, low)})} in the doc, {where} in the RTL")
    for container, name, high, low in sorted(rtl - doc, key=str):
        if not [f for f in doc if f[1] == name and f[0] == container]:
            fail(f"{what} {container}.{name}: bits {fmt({(high, low)})} in the RTL, missing from the doc")


def compare_codes(what, doc_rows, rtl, prefix, optional=()):
    doc = {name: int(code) for code, name, *_ in doc_rows if code.isdigit()}
    if len(doc) != len(doc_rows):
        fail(f"doc: {what} table has rows without a numeric code")
    rtl = {key[len(prefix):]: value for key, value in rtl.items()}
    for name in set(doc) | set(rtl):
        if name in optional and name not in doc:
            continue
        if doc.get(name) != rtl.get(name):
            fail(f"{what} {name}: {doc.get(name)} in the doc, {rtl.get(name)} in the RTL")


def hexed(value):
    return "none" if value is None else hex(value)


def fmt(bits):
    return ", ".join(f"[{h}:{l}]" if h != l else f"[{h}]" for h, l in sorted(bits, reverse=True)) or "none"


untraced = []
summary = []


# header names, the doc's field name under its register's prefix unless listed here
PREFIXES = {"IRQ_STATUS": "IRQ", "IRQ_ENABLE": "IRQ", "ERR_STATUS": "ERR", "FRAME_ARMED": "FRAME",
            "FRAME_CURRENT": "FRAME", "NOISE_FRAME": "NOISE", **{f"FRAME_CFG{w}": f"CFG{w}" for w in range(4)},
            **{f"DESC{w}": "DESC_RANGE" for w in range(3, 7)}}
HEADER_STEMS = {
    ("COMPL3", "OVERFLOW_COUNT"): "COMPL3_OVERFLOW", ("COMPL3", "DROP_COUNT"): "COMPL3_DROP",
    ("COMPL4", "WINDOW_COUNT"): "COMPL4_WINDOW", ("COMPL4", "READ_ERROR_COUNT"): "COMPL4_READ_ERROR",
    ("COMPL4", "WRITE_ERROR_COUNT"): "COMPL4_WRITE_ERROR", ("COMPL4", "INVALID_REASON"): "COMPL4_REASON",
    ("DESC7", "HARQ_IN_ADDR"): "@DESC_HARQ_IN_LO", ("DESC8", "HARQ_IN_ADDR"): "@DESC_HARQ_IN_HI DESC_ADDR_HI",
    ("DESC9", "HARQ_OUT_ADDR"): "@DESC_HARQ_OUT_LO", ("DESC10", "HARQ_OUT_ADDR"): "@DESC_HARQ_OUT_HI DESC_ADDR_HI",
    ("DESC11", "OUT_ADDR"): "@DESC_OUT_LO", ("DESC12", "OUT_ADDR"): "@DESC_OUT_HI DESC_ADDR_HI",
    ("CODE_H2", "K0_RV0"): "CODE_K0_LOW", ("CODE_H2", "K0_RV1"): "CODE_K0_HIGH",
    ("CODE_H3", "K0_RV2"): "CODE_K0_LOW", ("CODE_H3", "K0_RV3"): "CODE_K0_HIGH",
}
HEADER_RESETS = {"ID": "ID_VALUE", "DECODE_BUDGET": "DECODE_BUDGET_OFF"}
HEADER_SIZES = {"NUM_USERS": "NUM_USERS", "NUM_CODES": "NUM_CODES", "JOB_QUEUE_DEPTH": "JOB_QUEUE_DEPTH",
                "COMPL_RING_DEPTH": "COMPL_RING_DEPTH", "JOB_TABLE_DEPTH": "NUM_JOBS", "NUM_CW": "NUM_CW",
                "DESC_WORDS": "DESC_WORDS", "DESC_USED_WORDS": "DESC_STORED", "COMPL_WORDS": "COMPL_WORDS"}


class Header:
    def __init__(self, macros):
        self.macros, self.used = macros, {"BNC_FIELD_GET", "BNC_FIELD_PUT"}

    def value(self, name, *arguments):
        self.used.add(name)
        return header_value(self.macros, name, *arguments)

    def expect(self, name, expected, label, *arguments):
        if name not in self.macros:
            fail(f"header: {name} missing, for {label}")
        elif self.value(name, *arguments) != expected:
            fail(f"header: {name}{arguments if arguments else ''} is 0x{self.value(name, *arguments):X}, "
                 f"{label} is 0x{expected:X}")

    def field(self, container, name, high, low, word=None):
        label = f"{container}.{name} {fmt({(high, low)})}"
        prefix = PREFIXES.get(container, container)
        stems = HEADER_STEMS.get((container, name), name if name.startswith(prefix) else f"{prefix}_{name}")
        for stem in stems.split():
            macro = "BNC_" + stem.lstrip("@")
            width = high - low + 1
            if stem.startswith("@"):
                self.expect(macro, word, label + " word")
            elif macro + "_MASK" in self.macros:
                self.expect(macro + "_MASK", ((1 << width) - 1) << low, label)
                self.expect(macro + "_SHIFT", low, label)
            elif macro in self.macros and width == 1:
                self.expect(macro, 1 << low, label)
            elif macro in self.macros and width == 32 and word is not None:
                self.expect(macro, word, label + " word")
            else:
                fail(f"header: neither {macro}_MASK nor {macro} defined, for {label}")


def check_header(header, doc_regs, doc_users, err_bits, layouts, rtl, control, noise_cell):
    for name, entry in doc_regs.items():
        array = re.fullmatch(r"(JOB_DESC|COMPL_ENTRY)(\d+)", name)
        if array:
            header.expect(f"BNC_{array[1]}", entry["offset"], f"{name} offset", int(array[2]))
        else:
            header.expect(f"BNC_{name}", entry["offset"], f"{name} offset")
        if entry["reset"]:
            header.expect(f"BNC_{HEADER_RESETS.get(name, name + '_RESET')}", entry["reset"], f"{name} reset")
        for field, high, low, _ in entry["fields"]:
            if name != "ERR_STATUS" or field in err_bits:
                header.field(name, field, high, low)
    for name, bit in err_bits.items():
        header.field("ERR_STATUS", name, bit, bit)
    for offset, entry in doc_users.items():
        stem = "BNC_USER_" + entry["name"].removeprefix("USER_")
        for user in range(control.value("NUM_USERS")):
            if offset == "slot":
                expected = control.value("REG_USER_SLOT_DROPS") + 4 * user
            else:
                expected = control.value("REG_USER_BASE") + control.value("REG_USER_STRIDE") * user + offset
            header.expect(stem, expected, f"{entry['name']} of user {user}", user)
        if entry["reset"]:
            header.expect(f"BNC_{HEADER_RESETS.get(entry['name'], entry['name'] + '_RESET')}", entry["reset"],
                          f"{entry['name']} reset")
        for field, high, low, _ in entry["fields"]:
            header.field("USER", field, high, low)
    for fields in layouts:
        for container, name, high, low in fields:
            word = int(re.search(r"\d+$", container)[0]) if re.search(r"\d+$", container) else None
            header.field(container, name, high, low, word)
    range_words = sorted(int(c[4:]) for c, n, _, _ in layouts[0] if n == "FIRST")
    for index, word in enumerate(range_words):
        header.expect("BNC_DESC_RANGE_WORD", word, f"word of range {index}", index)
    for name in ("USER_BASE", "USER_STRIDE", "CODE_BASE", "CODE_STRIDE", "CODE_CIRCULANT"):
        header.expect(f"BNC_{name}", control.value("REG_" + name), f"REG_{name}")
    for entry, word in ((0, 0), (7, 7)):
        base = control.value("REG_CODE_BASE") + control.value("REG_CODE_STRIDE") * entry
        header.expect("BNC_CODE_HEADER", base + 4 * word, f"code entry {entry} header word {word}", entry, word)
        header.expect("BNC_CODE_CIRC", base + control.value("REG_CODE_CIRCULANT") + 4 * 255,
                      f"code entry {entry} circulant word 255", entry, 255)
    for macro, param in HEADER_SIZES.items():
        header.expect(f"BNC_{macro}", control.value(param), param)
    for prefix, values in rtl.items():
        for name, value in values.items():
            header.expect(f"BNC_{prefix}{name}", value, f"{prefix}{name} in the RTL")
    fraction = re.search(r"(\d+) fraction bits", noise_cell)
    if fraction:
        header.expect("BNC_NOISE_VAR_FRAC", int(fraction[1]), "NOISE_VAR fraction bits")
    else:
        fail("doc: NOISE_VAR does not give its fraction bits")
    for name in sorted(set(header.macros) - header.used):
        fail(f"header: {name} has no register, field, reset, size or code in the doc or RTL")


def check_errors(rows, known, statuses, counts):
    text = " ".join(effect for _, _, effect in rows)
    for token in re.findall(r"\b[A-Z][A-Z0-9]*(?:_[A-Z0-9]+)+(?:\.[A-Z][A-Z0-9_]*)?", text):
        if token not in known:
            fail(f"doc: Errors table names {token}, which is no register, field, bit or code")
    for status in re.findall(r"status ([A-Z_]+)", text):
        if status not in statuses:
            fail(f"doc: Errors table names status {status}, which the completion does not have")
    for count in counts:
        if not re.search(rf"\b{count}\b", text):
            fail(f"doc: completion count {count} is not named by any row of the Errors table")


def main():
    pkg = Module("pkg/bnc_pkg.sv", None)
    control = Module("control/bnc_control_pkg.sv", pkg)
    host = Module("control/bnc_host.sv", control)
    frame = Module("control/bnc_host_frame.sv", control)
    users = Module("control/bnc_user_table.sv", control)
    shadow = Module("control/bnc_code_shadow.sv", control)
    tables = rst_tables(read(DOC))
    header = Header(header_macros(read(HEADER)))
    if errors:
        return
    try:
        doc_regs, doc_blocks = doc_registers(tables)
        doc_user = doc_users(tables)
        err_rows = table(tables, "Register map", ["Bit", "Name", "Set when"])
        err_bits = {name: int(bit) for bit, name, _ in err_rows if bit.isdigit()}
        if "ERR_STATUS" in doc_regs:
            doc_regs["ERR_STATUS"]["fields"] = [(name, bit, bit, "") for name, bit in err_bits.items()]
        descriptor = doc_layout(table(tables, "Job descriptors", ["Word", "Bits", "Field"]), "Job descriptors",
                                lambda w: f"DESC{w}")
        completion = doc_layout(table(tables, "Completion records", ["Word", "Bits", "Field"]),
                                "Completion records", lambda w: f"COMPL{w}")
        code = doc_layout(table(tables, "Code table", ["Word", "Bits", "Field"]), "Code table",
                          lambda w: "CODE_CIRC" if w is None else f"CODE_H{w}")
        statuses = table(tables, "Completion records", ["Code", "STATUS", "Meaning"])
        reasons = table(tables, "Validation", ["Code", "Reason", "Condition"])
        results = table(tables, "Code table", ["RESULT", "Reason"])
        error_rows = table(tables, "Errors", ["Error", "Detected by", "Effect"])

        rtl_regs, rtl_blocks = rtl_registers(pkg, host, frame)
        compare_registers(doc_regs, rtl_regs, doc_blocks, rtl_blocks)
        completion_names = {name for _, name, _, _ in completion}
        compare_users(doc_user, rtl_users(users), completion_names)
        if len(err_bits) != len(err_rows) or not err_bits:
            fail("doc: ERR_STATUS table has rows without a bit number, or none")
        compare_layout("descriptor", descriptor, rtl_descriptor(control))
        compare_layout("completion", completion, rtl_completion(control))
        compare_layout("code table", code, rtl_code(shadow))
        enums = {"STATUS_": enum_values(pkg, "status_e"), "INVALID_": enum_values(pkg, "invalid_reason_e"),
                 "CODE_RESULT_": enum_values(control, "code_result_e"), "MOD_": enum_values(pkg, "modulation_e"),
                 "FFT_": enum_values(pkg, "fft_size_e"),
                 "CODE_CMD_": {n: control.value(n) for n in control.params if n.startswith("CODE_CMD_")}}
        enums = {prefix: {name[len(prefix):]: value for name, value in values.items()}
                 for prefix, values in enums.items()}
        compare_codes("STATUS", statuses, {"STATUS_" + k: v for k, v in enums["STATUS_"].items()}, "STATUS_")
        compare_codes("INVALID_REASON", reasons, {"INVALID_" + k: v for k, v in enums["INVALID_"].items()},
                      "INVALID_", optional=("NONE",))
        if {int(code) for code, _ in results if code.isdigit()} != set(enums["CODE_RESULT_"].values()):
            fail(f"CODE_STATUS.RESULT: codes {[code for code, _ in results]} in the doc, "
                 f"{sorted(enums['CODE_RESULT_'].values())} in the RTL")
        known = set(doc_regs) | completion_names | {f"ERR_STATUS.{name}" for name in err_bits} | \
            {name for _, name, _ in statuses} | {name for _, name, _ in reasons}
        counts = sorted(n for n in completion_names if n.endswith("_COUNT") or n == "DECODE_FAIL")
        check_errors(error_rows, known, {name for _, name, _ in statuses}, counts)
        check_header(header, doc_regs, doc_user, err_bits, [descriptor, completion, code], enums, control,
                     doc_regs.get("NOISE_VAR", {}).get("cell", ""))
        fields = sum(len(entry["fields"]) for entry in doc_regs.values()) + \
            sum(len(entry["fields"]) for entry in doc_user.values())
        summary.append(f"{len(doc_regs)} registers and {len(doc_user)} user words with {fields} fields, "
                       f"{len(descriptor)} descriptor, {len(completion)} completion and {len(code)} code table "
                       f"fields, {len(err_bits)} error bits, {len(header.used)} header macros")
    except (KeyError, AttributeError, TypeError, ValueError, SyntaxError, NameError, IndexError) as error:
        fail(f"stopped on a construct it cannot read: {type(error).__name__}: {error}")


if __name__ == "__main__":
    main()
    for message in errors:
        print(f"check_interface: {message}")
    if untraced:
        print(f"check_interface: reset value not traced to a flip-flop, not compared: {', '.join(untraced)}")
    print(f"check_interface: compared {summary[0] if summary else 'nothing'}")
    print(f"check_interface: {'FAIL' if errors else 'PASS'}, {len(errors)} mismatches")
    sys.exit(1 if errors else 0)
