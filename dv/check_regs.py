#!/usr/bin/env python3
# =============================================================================
# check_regs.py : compare the register header with the specification
# =============================================================================

import argparse
import re
import sys

# Header macros the specification has no value for
EXCEPTIONS = {
    # The event kind of an empty queue. EVT_HEAD reads 0 then.
    "INV_FCE_EVT_NONE",
}

# Header names of register groups that differ from the register name
GROUP_PREFIX = {
    # one macro set serves both registers of the shared layout
    "IRQ_STATUS": "IRQ",
    "IRQ_ENABLE": "IRQ",
    # the fields already start with token_, so TOKEN_CFG would repeat it
    "TOKEN_CFG": "TOKEN",
}

# Header names of single values that differ from the field name
VALUE_MACRO = {
    # the release numbers of the ID fields are named as a version
    ("ID", "major"): "INV_FCE_VERSION_MAJOR",
    ("ID", "minor"): "INV_FCE_VERSION_MINOR",
}
FIELD_NAME = {
    # the header shortens the flag to its last word
    "header_malformed": "MALFORMED",
}

# Header stems of register fields that differ from the derived name
FIELD_MACRO = {
    # the TPID value field repeats the register name
    ("TPIDn", "tpid"): "INV_FCE_TPID_VALUE",
}

# Header prefix of the codes listed in a field's meaning
CODE_PREFIX = {
    ("CPL_HEAD", "status"): "ST",
    ("EVT_HEAD", "kind"): "EVT",
    ("action", "kind"): "ACT",
    ("action", "vlan_op"): "VLAN",
    ("exception", "reason"): "EXC",
}

# numbers the specification writes as words
ORDINAL = {"first": 0, "second": 1, "third": 2}
COUNT_WORD = {"one": 1, "two": 2, "three": 3, "four": 4}

# Header values that the specification gives in its text, each pattern
# matching exactly once
PROSE = [
    (r"RESERVE bits (\d+):(\d+) set", "INV_FCE_RESERVE_MASK",
     lambda hi, lo: ((1 << (int(hi) - int(lo) + 1)) - 1) << int(lo)),
    (r"an (\d+)-entry command FIFO", "INV_FCE_CMD_FIFO_DEPTH", int),
    (r"completion queue and the event queue hold (\d+) entries each",
     "INV_FCE_CPL_QUEUE_DEPTH", int),
    (r"completion queue and the event queue hold (\d+) entries each",
     "INV_FCE_EVT_QUEUE_DEPTH", int),
    (r"bucket size, 0 refuses every record, above (\d+) acts as \1",
     "INV_FCE_TOKEN_BURST_MAX", int),
    # prefix lengths
    (r"a prefix length above (\d+) \(PROFILE_SET\)", "INV_FCE_CMD_PROF_PREFIX_MAX", int),
    (r"src_prefix ip_src prefix length, 0 to (\d+)", "INV_FCE_CMD_PROF_PREFIX_MAX", int),
    (r"dst_prefix ip_dst prefix length, 0 to (\d+)", "INV_FCE_CMD_PROF_PREFIX_MAX", int),
    # IPv4-mapped addresses
    (r"that is (\d+) zero bits, (\d+) one bits and the (\d+)-bit address",
     "INV_FCE_KEY_IPV4_MAPPED_MARK", lambda zeros, ones, address: (1 << int(ones)) - 1),
    (r"that is (\d+) zero bits, (\d+) one bits and the (\d+)-bit address",
     "INV_FCE_KEY_IPV4_MAPPED_MARK_LSB", lambda zeros, ones, address: int(address)),
    # exception record beats
    (r"An exception record is (\w+) header beats", "INV_FCE_EXC_HDR_BEATS",
     lambda word: COUNT_WORD.get(word, -1)),
    (r"A record is therefore (\d+) or (\d+) beats", "INV_FCE_EXC_MAX_BEATS",
     lambda fewest, most: int(most)),
    (r"followed by the first min\(L, (\d+)\) bytes", "INV_FCE_EXC_FRAME_BYTES", int),
    (r"The (\w+) header beat carries the frame's key", "INV_FCE_EXC_KEY_BEAT",
     lambda word: ORDINAL.get(word, -1)),
    (r"The (\w+) carries the metadata below", "INV_FCE_EXC_META_BEAT",
     lambda word: ORDINAL.get(word, -1)),
    (r"carries the frame's key as parsed, unmasked, in ``tdata\[(\d+):(\d+)\]``",
     "INV_FCE_EXC_KEY_LSB", lambda high, low: int(low)),
    (r"carries the frame's key as parsed, unmasked, in ``tdata\[(\d+):(\d+)\]``",
     "INV_FCE_EXC_KEY_WIDTH", lambda high, low: int(high) - int(low) + 1),
    (r"metadata below \(``inv_exc_meta_t``\) in ``tdata\[(\d+):0\]``, with zeros above",
     "INV_FCE_EXC_META_BITS", lambda high: int(high) + 1),
    # parse graph
    (r"A write of 1 to GRAPH_CTRL bit (\d+) commits the shadow", "INV_FCE_GRAPH_CTRL_COMMIT",
     lambda bit: 1 << int(bit)),
    (r"It holds (\w+) TPID values, a state table of (\d+) entries and a transition table of "
     r"(\d+) entries", "INV_FCE_GRAPH_TPIDS", lambda tpids, states, trans: COUNT_WORD.get(tpids, -1)),
    (r"It holds (\w+) TPID values, a state table of (\d+) entries and a transition table of "
     r"(\d+) entries", "INV_FCE_GRAPH_STATES", lambda tpids, states, trans: int(states)),
    (r"It holds (\w+) TPID values, a state table of (\d+) entries and a transition table of "
     r"(\d+) entries", "INV_FCE_GRAPH_TRANSITIONS", lambda tpids, states, trans: int(trans)),
]

NUMBER = r"(?:0x[0-9A-F]+|\d+)"


class Checker:
    def __init__(self, values, defines):
        self.values = values
        self.defines = defines
        self.used = set()
        self.compared = set()
        self.errors = []
        self.counts = dict(registers=0, resets=0, fields=0, codes=0, values=0)
        self.unnamed = set()

    def error(self, message):
        self.errors.append(message)

    def has(self, name):
        return name in self.values

    def expect(self, name, value, what, count=None):
        if name not in self.values:
            return False
        self.used.add(name.split("(")[0])
        self.compared.add(name)
        if self.values[name] != value:
            self.error(f"{name} is {show(self.values[name])}, the specification gives "
                       f"{show(value)} ({what})")
        if count:
            self.counts[count] += 1
        return True


def show(value):
    return f"0x{value:X} ({value})" if 9 < value < 1024 else f"0x{value:X}"


# =============================================================================
# Specification tables
# =============================================================================

def read_tables(text):
    lines = text.splitlines()
    tables = []
    section = ""
    paragraph = []
    row = 0
    while row < len(lines):
        line = lines[row]
        underline = lines[row + 1] if row + 1 < len(lines) else ""
        heading = re.match(r"(\d+(?:\.\d+)*)\.? ", line)
        if heading and re.fullmatch(r"[-=~]{3,}", underline) and len(underline) >= len(line):
            section = heading.group(1)
            paragraph = []
            row += 2
            continue
        if not re.fullmatch(r"=+( +=+)+ *", line):
            # the intro of a table is the last paragraph before it
            if line.strip():
                paragraph = paragraph + [line.strip()] if lines[row - 1].strip() else [line.strip()]
            row += 1
            continue

        borders = [row]
        row += 1
        while row < len(lines) and len(borders) < 3:
            if lines[row].strip() == line.strip():
                borders.append(row)
            row += 1
        if len(borders) < 3:
            tables.append(dict(section=section, intro="", first_line=borders[0] + 1, rows=[],
                               bad=[(borders[0] + 1, "table without a header and a closing border")]))
            continue
        columns = [match.span() for match in re.finditer(r"=+", line)]
        table = dict(section=section, intro=" ".join(paragraph), first_line=borders[0] + 1,
                     rows=[], bad=[])
        for number in range(borders[0] + 1, borders[-1]):
            if number == borders[1] or not lines[number].strip():
                continue
            cells = split_row(lines[number], columns)
            if cells is None:
                table["bad"].append((number + 1, lines[number]))
            elif number < borders[1]:
                table["header"] = [cell.lower() for cell in cells]
            elif not cells[0] and table["rows"]:
                last = table["rows"][-1]
                for index, cell in enumerate(cells):
                    last[0][index] = f"{last[0][index]} {cell}".strip()
            else:
                table["rows"].append((cells, number + 1))
        tables.append(table)
        paragraph = []
    return tables


def split_row(line, columns):
    cells = []
    for index, (start, end) in enumerate(columns):
        last = index == len(columns) - 1
        cells.append(line[start:].strip() if last else line[start:end].strip())
        gap_end = None if last else columns[index + 1][0]
        if not last and line[end:gap_end].strip():
            return None
    if line[:columns[0][0]].strip():
        return None
    return cells


def parse_bits(text, top):
    match = re.fullmatch(r"(\d+)(?::(\d+))?", text)
    if not match:
        return None
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) else high
    if low > high or high > top:
        return None
    return low, high - low + 1


def bit_mask(low, width):
    return ((1 << width) - 1) << low


# =============================================================================
# Register map, section 8
# =============================================================================

def check_summary(check, table, counters, spec_registers, nic_only=None):
    """Rows of a register summary: section 8.2, or with nic_only the parse
    graph registers of section 8.7, whose offsets go into that set."""
    family_counts = {}
    section = table["section"]
    windows = []
    for cells, line in table["rows"]:
        offset_text, name, access, reset = cells[:4]
        offsets = re.fullmatch(rf"({NUMBER})(?: - ({NUMBER}))?", offset_text)
        family = re.fullmatch(r"([A-Z][A-Z0-9_]*[A-Z_])(\d+)-(\d+)", name)
        indexed = re.fullmatch(r"([A-Z]+)n_([A-Z]+)", name)
        counter_block = re.fullmatch(r"CNT port (\d+)", name)
        if (not offsets or access not in ("RO", "RW", "W1C", "WO", "RO/W1C")
                or not (re.fullmatch(NUMBER, reset)
                        or reset in ("build", "n/a", "see 8.3", "see 8.7", "section 3.5"))
                or not (family or indexed or counter_block
                        or re.fullmatch(r"[A-Z][A-Z0-9_]*", name))):
            check.error(f"section {section}, line {line}: cannot parse '{' '.join(cells)}'")
            continue
        start = int(offsets.group(1), 16)
        end = int(offsets.group(2), 16) if offsets.group(2) else start

        # a window that another section lists register by register
        if reset == "see 8.7":
            windows.append((name, start, end, line))
            continue

        if indexed:
            stem, suffix = indexed.groups()
            at = re.fullmatch(rf".* at ({NUMBER}) \+ (\d+)n", cells[4])
            if not at or int(at.group(1), 16) != start:
                check.error(f"section {section}, line {line}: the description of {name} does not "
                             f"give its offsets from 0x{start:03X}")
                continue
            stride = int(at.group(2))
            members = [(f"{stem}{index}_{suffix}", start + stride * index,
                        [f"INV_FCE_REG_{stem}_{suffix}({index})"])
                       for index in range((end - start) // stride + 1)]
            family_counts[f"{stem}_{suffix}"] = len(members)
        elif family:
            stem, first, last = family.group(1), int(family.group(2)), int(family.group(3))
            members = [(f"{stem}{index}", start + 4 * (index - first), [f"INV_FCE_REG_{stem}({index})"])
                       for index in range(first, last + 1)]
            family_counts[stem] = len(members)
        elif counter_block:
            port = int(counter_block.group(1))
            members = [(f"CNT{port}_{counter}", start + offset,
                        [f"INV_FCE_REG_CNT({port},INV_FCE_CNT_{counter})"])
                       for counter, offset in counters]
            spec_registers[f"CNT port {port}"] = start
        else:
            members = [(name, start, [])]
            port_index = re.fullmatch(r"([A-Z_]+[A-Z_])(\d)", name)
            if port_index:
                members[0][2].append(f"INV_FCE_REG_{port_index.group(1)}({port_index.group(2)})")
        if not members or members[-1][1] != end:
            check.error(f"section {section}, line {line}: offsets {offset_text} do not hold "
                         f"the registers of {name}")

        for register, offset, computed in members:
            if offset % 4:
                check.error(f"section {section}, line {line}: {register} at 0x{offset:03X} is not "
                            "aligned")
            if register in spec_registers:
                check.error(f"section {section}, line {line}: {register} is listed twice")
            if offset in [value for key, value in spec_registers.items()
                          if not key.startswith(("reset ", "CNT port "))]:
                check.error(f"section {section}, line {line}: {register} at 0x{offset:03X} "
                            "shares its offset with another register")
            spec_registers[register] = offset
            if nic_only is not None:
                nic_only.add(offset)
            names = [f"INV_FCE_REG_{register}"] + computed
            found = [check.expect(macro, offset, f"offset of {register}") for macro in names]
            if any(found):
                check.counts["registers"] += 1
            else:
                check.error(f"the header has no offset macro for {register} (0x{offset:03X})")

        if re.fullmatch(NUMBER, reset):
            group = re.sub(r"\d+$", "", name)
            for macro in (f"INV_FCE_{name}_DEFAULT", f"INV_FCE_{name}_VALUE",
                          f"INV_FCE_{group}_DEFAULT", f"INV_FCE_{group}_VALUE"):
                if check.expect(macro, int(reset, 0), f"reset of {name}"):
                    check.counts["resets"] += 1
                    break
            spec_registers[f"reset {name}"] = int(reset, 0)

    if nic_only is not None:
        for stem, macro in (("TPID", "INV_FCE_GRAPH_TPIDS"), ("STATE_A", "INV_FCE_GRAPH_STATES"),
                            ("STATE_B", "INV_FCE_GRAPH_STATES"),
                            ("TRANS_VALUE", "INV_FCE_GRAPH_TRANSITIONS"),
                            ("TRANS_ACTION", "INV_FCE_GRAPH_TRANSITIONS")):
            if stem not in family_counts:
                check.error(f"section {section} has no {stem} registers")
            else:
                check.expect(macro, family_counts[stem], f"number of {stem} registers", "values")
        return windows

    # depths of the staging register families
    for stem, macro in (("CMD_KEY", "INV_FCE_KEY_WORDS"), ("CMD_MASK", "INV_FCE_KEY_WORDS"),
                        ("CMD_ACT", "INV_FCE_ACT_WORDS")):
        if stem not in family_counts:
            check.error(f"section 8.2 has no {stem} registers")
        else:
            check.expect(macro, family_counts[stem], f"number of {stem} registers", "values")

    # counter blocks
    if "CNT port 0" in spec_registers and "CNT port 1" in spec_registers:
        check.expect("INV_FCE_REG_CNT_BASE", spec_registers["CNT port 0"], "counter block of port 0",
                     "values")
        check.expect("INV_FCE_REG_CNT_STRIDE",
                     spec_registers["CNT port 1"] - spec_registers["CNT port 0"],
                     "distance of the counter blocks", "values")
    else:
        check.error("section 8.2 does not give the counter blocks of both ports")
    return windows


def check_unmapped(check, flat, spec_registers, nic_only, windows):
    """The offsets that section 8.2 lists as unmapped must be exactly those
    that no register of its summary or of section 8.7 holds."""
    match = re.search(r"Every other offset is unmapped, including (.*?)\. In the lookup variant "
                      rf"({NUMBER}) to ({NUMBER}) and the registers of section 8\.7 are unmapped "
                      r"as well", flat)
    if not match:
        check.error("section 8.2 does not list the unmapped offsets")
        return
    listed = set()
    for item in re.split(r", | and ", match.group(1)):
        span = re.fullmatch(rf"({NUMBER})(?: to ({NUMBER})| (upward))?"
                            r"( outside the registers of section 8\.7)?", item.strip())
        if not span:
            check.error(f"section 8.2: cannot parse unmapped offsets '{item}'")
            continue
        first = int(span.group(1), 16)
        last = 0xFFC if span.group(3) else int(span.group(2) or span.group(1), 16)
        offsets = set(range(first, last + 1, 4))
        if span.group(4):
            offsets -= nic_only
        listed |= offsets

    # the summary window of the graph holds every register of section 8.7
    for name, first, last, line in windows:
        outside = sorted(offset for offset in nic_only if not first <= offset <= last)
        if outside:
            check.error(f"section 8.2, line {line}: {name} window 0x{first:03X} to 0x{last:03X} "
                        f"does not hold 0x{outside[0]:03X} of section 8.7")
    registers = {offset for name, offset in spec_registers.items()
                 if not name.startswith(("reset ", "CNT port "))}
    unmapped = set(range(0, 0x1000, 4)) - registers
    for offset in sorted(listed & registers):
        check.error(f"section 8.2 lists 0x{offset:03X} as unmapped, but the summary maps it")
    for offset in sorted(unmapped - listed):
        check.error(f"section 8.2 does not list 0x{offset:03X} as unmapped, and no register holds it")
    check.counts["values"] += 1

    # the lookup variant has no counter block of port 1 and no parse graph
    first, last = int(match.group(2), 16), int(match.group(3), 16)
    block = {offset for name, offset in spec_registers.items() if name.startswith("CNT1_")}
    lookup_extra = set(range(first, last + 1, 4)) - listed
    if block != lookup_extra:
        check.error(f"section 8.2: the offsets unmapped in the lookup variant, 0x{first:03X} to "
                    f"0x{last:03X}, are not those of the counter block of port 1")
    if not nic_only:
        check.error("section 8.7 gives no registers")


def check_counters(check, table):
    counters = []
    for cells, line in table["rows"]:
        offset, name = cells[0], cells[1]
        if not re.fullmatch(NUMBER, offset) or not re.fullmatch(r"[A-Z][A-Z0-9_]*", name):
            check.error(f"section 8.6, line {line}: cannot parse '{' '.join(cells)}'")
            continue
        counters.append((name, int(offset, 16)))
        if not check.expect(f"INV_FCE_CNT_{name}", int(offset, 16), f"counter {name}", "values"):
            check.error(f"the header has no offset macro for counter {name}")
    return counters


def register_group(register):
    """TOKEN_CFG0 and TOKEN_CFGn are TOKEN_CFG, STATEn_A is STATE_A."""
    indexed = re.fullmatch(r"([A-Z_]+)n(_[A-Z]+)?", register)
    if indexed:
        return indexed.group(1) + (indexed.group(2) or "")
    return re.sub(r"\d+$", "", register)


def field_stem(register, field):
    if (register, field) in FIELD_MACRO:
        return FIELD_MACRO[(register, field)], ""
    group = register_group(register)
    prefix = GROUP_PREFIX.get(group, group)
    # a field that repeats the register name drops it, miss_queue0 in MISS_CFG
    repeated = prefix.split("_")[0].lower() + "_"
    if field.startswith(repeated):
        field = field[len(repeated):]
    # a field of an indexed register that repeats its last word drops it,
    # state_value in TRANSn_STATE
    last_word = prefix.split("_")[-1].lower()
    if re.fullmatch(r"[A-Z_]+n_[A-Z]+", register):
        if field.startswith(last_word + "_"):
            field = field[len(last_word) + 1:]
        elif field == last_word:
            return f"INV_FCE_{prefix}", ""
    index = ""
    port = re.fullmatch(r"(.*[a-z])(\d)", field)
    if port:
        field, index = port.group(1), f"({port.group(2)})"
    return f"INV_FCE_{prefix}_{field.upper()}", index


def check_register_fields(check, tables, spec_registers):
    fields = {}
    constants = {}
    for table in tables:
        header = table["header"]
        bits_column = header.index("bits") if "bits" in header else header.index("bit")
        named = re.match(r"([A-Z][A-Z0-9_]+)(?: and ([A-Z][A-Z0-9_]+))?", table["intro"])
        for cells, line in table["rows"]:
            field = cells[header.index("field")]
            bits = parse_bits(cells[bits_column], 31)
            if "register" in header:
                registers = [cells[header.index("register")]]
            elif named:
                registers = [name for name in named.groups() if name]
            else:
                registers = []
            if not bits or not registers or not re.fullmatch(r"[a-z][a-z0-9_]*", field):
                check.error(f"section {table['section']}, line {line}: cannot parse "
                            f"'{' '.join(cells)}'")
                continue
            for register in registers:
                fields.setdefault(register, []).append((field, bits, cells, header, line))

    compared = set()
    for register, register_fields in fields.items():
        family = re.fullmatch(r"([A-Z_]+)n(_[A-Z]+)?", register)
        if register not in spec_registers and not (
                family and f"{family.group(1)}0{family.group(2) or ''}" in spec_registers):
            check.error(f"section 8: field table of {register}, which section 8.2 does not list")
        used_bits = 0
        reset = 0
        for field, (low, width), cells, header, line in register_fields:
            mask = bit_mask(low, width)
            if used_bits & mask:
                check.error(f"section 8, line {line}: {register}.{field} overlaps another field")
            used_bits |= mask

            stem, index = field_stem(register, field)
            expected = {f"{stem}_SHIFT{index}": low, f"{stem}_MASK{index}": mask}
            if width == 1:
                expected[f"{stem}{index}"] = mask
            if not any(check.has(name) for name in expected) and len(register_fields) == 1:
                expected = {f"INV_FCE_{register_group(register)}_MASK": mask}
            for name, value in expected.items():
                check.expect(name, value, f"{register}.{field}")
            if not any(check.has(name) for name in expected):
                check.unnamed.add((stem, index))
            elif (stem, index) not in compared:
                compared.add((stem, index))
                check.counts["fields"] += 1

            if "reset" in header:
                if not re.fullmatch(NUMBER, cells[header.index("reset")]):
                    check.error(f"section 8, line {line}: cannot parse reset of {register}.{field}")
                else:
                    reset |= int(cells[header.index("reset")], 0) << low
            if "value" in header:
                value = re.fullmatch(rf"(?:.*, )?({NUMBER})(?: \(.*\))?", cells[header.index("value")])
                if value:
                    constants.setdefault(register, []).append((field, low, width, int(value.group(1), 0)))
            if (register, field) in CODE_PREFIX:
                check_codes(check, CODE_PREFIX[(register, field)], cells[-1], line)

        if any("reset" in header for _, _, _, header, _ in register_fields):
            summary = spec_registers.get(f"reset {register}")
            if summary is not None and summary != reset:
                check.error(f"section 8: the field resets of {register} give 0x{reset:08X}, "
                            f"the summary 0x{summary:08X}")

    # constant registers, ID
    for register, parts in constants.items():
        composed = 0
        for field, low, width, value in parts:
            if value >> width:
                check.error(f"section 8.3: {register}.{field} value 0x{value:X} is wider than the field")
            composed |= value << low
            if (register, field) in VALUE_MACRO:
                check.expect(VALUE_MACRO[(register, field)], value, f"{register}.{field}", "values")
        if spec_registers.get(f"reset {register}") != composed:
            check.error(f"section 8: the fields of {register} give 0x{composed:08X}, the summary "
                        f"0x{spec_registers.get(f'reset {register}', 0):08X}")


def check_codes(check, prefix, text, line):
    # a reference after the list, "(section 5.2)"
    text = re.sub(r"\s*\(section [\d.]+\)$", "", text)
    items = [item.strip() for item in text.split(",")]
    found = 0
    for item in items:
        code = re.fullmatch(r"(\d+) ([A-Za-z_]+)", item)
        if not code:
            check.error(f"line {line}: cannot parse code '{item}'")
        elif code.group(2).isupper():
            found += 1
            if not check.expect(f"INV_FCE_{prefix}_{code.group(2)}", int(code.group(1)),
                                f"code {code.group(2)}", "codes"):
                check.error(f"the header has no INV_FCE_{prefix}_{code.group(2)}")
    if not found:
        check.error(f"line {line}: no codes in '{text}'")


# =============================================================================
# Key, action and exception record layouts
# =============================================================================

def check_layout(check, table, group, prefix, size_macro=None, number_prefix=None):
    header = table["header"]
    covered = 0
    numbers = []
    for cells, line in table["rows"]:
        field = cells[header.index("field")]
        bits = parse_bits(cells[header.index("bits")], 511)
        if not bits or not re.fullmatch(r"[a-z][a-z0-9_]*", field):
            check.error(f"section {table['section']}, line {line}: cannot parse '{' '.join(cells)}'")
            continue
        low, width = bits
        covered |= bit_mask(low, width)

        stem = f"{prefix}_{field.upper()}"
        expected = {f"{stem}_LSB": low, f"{stem}_WIDTH": width}
        if width == 1:
            expected[f"{stem}_BIT"] = low
        found = [check.expect(name, value, f"{group} {field}") for name, value in expected.items()]
        flags = re.findall(r"\[(\d+(?::\d+)?)\] ([a-z_]+)", cells[-1])
        if any(found):
            check.counts["fields"] += 1
        elif not flags:
            check.unnamed.add((stem, ""))

        # flags listed inside one field by their bit numbers in the layout,
        # which must fill the field exactly
        flag_bits = 0
        for flag_text, flag in flags:
            flag_name = FIELD_NAME.get(flag, flag.upper())
            flag_range = parse_bits(flag_text, low + width - 1)
            if not flag_range or flag_range[0] < low:
                check.error(f"section {table['section']}, line {line}: flag {flag} [{flag_text}] "
                            f"is not inside {field}")
                continue
            flag_low, flag_width = flag_range
            if flag_bits & bit_mask(flag_low, flag_width):
                check.error(f"section {table['section']}, line {line}: flag {flag} overlaps another")
            flag_bits |= bit_mask(flag_low, flag_width)
            if flag_width == 1:
                expected = {f"{prefix}_{flag_name}_BIT": flag_low}
            else:
                expected = {f"{prefix}_{flag_name}_LSB": flag_low,
                            f"{prefix}_{flag_name}_WIDTH": flag_width}
            for name, value in expected.items():
                if not check.expect(name, value, f"{group} flag {flag}"):
                    check.error(f"the header has no {name}")
            check.counts["fields"] += 1
        if flags and flag_bits != bit_mask(low, width):
            check.error(f"section {table['section']}, line {line}: the flags of {field} do not "
                        "fill its bits")

        # fields outside the field-enable map have no number
        if number_prefix and cells[0] == "none":
            if check.has(f"{number_prefix}_{field.upper()}"):
                check.error(f"{number_prefix}_{field.upper()} numbers a field that the "
                            "specification leaves out of the field-enable map")
        elif number_prefix:
            if not re.fullmatch(r"\d+", cells[0]):
                check.error(f"section {table['section']}, line {line}: cannot parse number '{cells[0]}'")
            elif not check.expect(f"{number_prefix}_{field.upper()}", int(cells[0]),
                                  f"number of {field}", "codes"):
                check.error(f"the header has no {number_prefix}_{field.upper()}")
            else:
                numbers.append(int(cells[0]))
        if (group, field) in CODE_PREFIX:
            check_codes(check, CODE_PREFIX[(group, field)], cells[-1], line)

    size = covered.bit_length()
    if covered != (1 << size) - 1:
        check.error(f"section {table['section']}: the {group} fields leave gaps")
    if size_macro:
        check.expect(size_macro, size, f"{group} width", "values")
    if number_prefix:
        if sorted(numbers) != list(range(len(numbers))):
            check.error(f"section {table['section']}: the field numbers are not 0 to "
                        f"{len(numbers) - 1}, each once")
        check.expect("INV_FCE_NUM_FIELDS", len(numbers), "number of key fields", "values")


def check_kinds(check, table):
    for cells, line in table["rows"]:
        if not re.fullmatch(r"\d+", cells[0]) or not cells[1]:
            check.error(f"section 3.3, line {line}: cannot parse '{' '.join(cells)}'")
            continue
        name = re.sub(r"[^A-Z0-9]+", "_", cells[1].upper())
        if not check.expect(f"INV_FCE_KIND_{name}", int(cells[0]), f"header kind {cells[1]}",
                            "codes"):
            check.error(f"the header has no INV_FCE_KIND_{name}")


def check_opcodes(check, table):
    for cells, line in table["rows"]:
        if not re.fullmatch(r"\d+", cells[0]) or not re.fullmatch(r"[A-Z][A-Z_]*", cells[1]):
            check.error(f"section 9.1, line {line}: cannot parse '{' '.join(cells)}'")
        elif not check.expect(f"INV_FCE_OP_{cells[1]}", int(cells[0]), f"opcode {cells[1]}", "codes"):
            check.error(f"the header has no INV_FCE_OP_{cells[1]}")


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--spec", required=True)
    parser.add_argument("--header", required=True)
    parser.add_argument("--values", required=True, help="output of check_regs.c")
    args = parser.parse_args()

    with open(args.spec, encoding="utf-8") as handle:
        spec = handle.read()
    with open(args.header, encoding="utf-8") as handle:
        defines = re.findall(r"^\s*#\s*define\s+(\w+)(\(?)(.*)$", handle.read(), re.M)
    values = {}
    with open(args.values, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            match = re.fullmatch(r"(INV_FCE_\S.*) (0x[0-9A-F]+)\s*", line)
            if not match:
                print(f"check_regs: {args.values}, line {number}: cannot parse '{line.strip()}'")
                return 1
            values[match.group(1).replace(" ", "")] = int(match.group(2), 16)
    if not values:
        print(f"check_regs: {args.values} holds no values")
        return 1
    check = Checker(values, defines)

    # tables by section and columns
    tables = read_tables(spec)
    for table in tables:
        for number, text in table["bad"]:
            check.error(f"section {table['section']}, line {number}: cannot parse '{text.strip()}'")
    chosen = {}
    register_tables = []
    for table in tables:
        section, header = table["section"], tuple(table.get("header", ()))
        kinds = {
            ("3.1", ("number", "field", "bits", "content")): "key",
            ("5.1", ("field", "bits", "meaning")): "action",
            ("7.1", ("field", "bits", "content")): "exception",
            ("8.2", ("offset", "name", "access", "reset", "description")): "summary",
            ("8.6", ("offset", "name", "counts")): "counters",
            ("9.1", ("op", "name", "fields used", "effect")): "opcodes",
            ("8.7", ("offset", "name", "access", "reset", "description")): "graph",
            ("3.3", ("kind", "name", "header")): "kinds",
        }
        kind = kinds.get((section, header))
        if kind:
            if kind in chosen:
                check.error(f"section {section}: more than one {kind} table")
            chosen[kind] = table
        elif section.split(".")[0] == "8" and "field" in header and ("bits" in header or "bit" in header):
            register_tables.append(table)
        elif section.split(".")[0] == "8":
            check.error(f"section {section}, line {table['first_line']}: table of unknown form")
    for kind in ("key", "action", "exception", "summary", "counters", "opcodes", "graph", "kinds"):
        if kind not in chosen:
            check.error(f"no {kind} table found in the specification")
    if check.errors:
        return report(check)

    spec_registers = {}
    counters = check_counters(check, chosen["counters"])
    windows = check_summary(check, chosen["summary"], counters, spec_registers)
    nic_only = set()
    check_summary(check, chosen["graph"], counters, spec_registers, nic_only)
    check_register_fields(check, register_tables, spec_registers)
    check_kinds(check, chosen["kinds"])
    check_layout(check, chosen["key"], "key", "INV_FCE_KEY", "INV_FCE_KEY_BITS", "INV_FCE_FLD")
    check_layout(check, chosen["action"], "action", "INV_FCE_ACTION", "INV_FCE_ACTION_BITS")
    check_layout(check, chosen["exception"], "exception", "INV_FCE_EXC", "INV_FCE_EXC_META_BITS")
    check_opcodes(check, chosen["opcodes"])

    flat = " ".join(spec.split())
    check_unmapped(check, flat, spec_registers, nic_only, windows)
    for pattern, macro, convert in PROSE:
        matches = re.findall(pattern, flat)
        if len(matches) != 1:
            check.error(f"the specification text matches '{pattern}' {len(matches)} times, not once")
            continue
        groups = matches[0] if isinstance(matches[0], tuple) else (matches[0],)
        check.expect(macro, convert(*groups), f"'{pattern}'", "values")

    # every offset the header gives is a register of the summary
    for name in values:
        if name.startswith("INV_FCE_REG_") and name not in check.compared:
            check.error(f"header offset {name} (0x{values[name]:X}) is not in the summary "
                        "of section 8.2")

    # every macro of the header is printed and compared
    for name, function, body in defines:
        if not body.strip():
            continue
        printed = any(key.split("(")[0] == name for key in values) if function else name in values
        if not printed:
            check.error(f"check_regs.c does not print {name}, so it is not checked")
        elif name not in check.used and name not in EXCEPTIONS and not name.startswith("INV_FCE_REG_"):
            check.error(f"header macro {name} has no counterpart in the specification")
    return report(check)


def report(check):
    for message in check.errors:
        print(f"check_regs: {message}")
    counts = check.counts
    print(f"check_regs: compared {counts['registers']} registers, {counts['resets']} reset values, "
          f"{counts['fields']} fields, {counts['codes']} codes and field numbers, "
          f"{counts['values']} other values ({len(check.unnamed)} fields of the specification "
          f"have no macro); {len(check.used)} of "
          f"{sum(1 for _, _, body in check.defines if body.strip())} header macros checked, "
          f"{len(EXCEPTIONS)} excepted")
    if check.errors:
        print(f"check_regs: FAILED with {len(check.errors)} error{'' if len(check.errors) == 1 else 's'}")
        return 1
    print("check_regs: PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
