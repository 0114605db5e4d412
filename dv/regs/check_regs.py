#!/usr/bin/env python3
"""Compare the register header, the package codes and the staging layout with the tables of the documents."""
import csv
import re
import sys

passed = 0
failed = 0


def check(ok, what):
    global passed, failed
    if ok:
        passed += 1
    else:
        failed += 1
        print("FAIL", what)


def tables(path):
    """Every csv-table of an rst file, by caption, as lists of rows."""
    lines = open(path, encoding="utf-8").read().splitlines()
    found = {}
    i = 0
    while i < len(lines):
        match = re.match(r"\.\. csv-table:: (.*)", lines[i])
        i += 1
        if not match:
            continue
        body = []
        while i < len(lines) and (lines[i].startswith("   ") or lines[i] == ""):
            if lines[i].startswith("   :header:"):
                body.insert(0, lines[i][len("   :header:"):])
            elif lines[i].strip() and not lines[i].startswith("   :"):
                body.append(lines[i])
            i += 1
        rows = list(csv.reader([line.strip() for line in body], skipinitialspace=True))
        found[match.group(1)] = rows
    return found


def need(found, caption):
    check(caption in found, "table '%s' present" % caption)
    return found.get(caption, [[]])


def bits_mask(bits):
    high, _, low = bits.partition(":")
    low = low or high
    return ((1 << (int(high) - int(low) + 1)) - 1) << int(low)


def bits_low(bits):
    return int(bits.partition(":")[2] or bits)


def number(text):
    return int(text, 0) if text not in ("", "input") else 0


def register_rows(rows):
    """Rows of a register table with the offset and name carried down."""
    header = rows[0]
    column = {name: index for index, name in enumerate(header)}
    offset = name = None
    for row in rows[1:]:
        if row[column["Offset"]]:
            offset = int(row[column["Offset"]], 16)
            name = row[column["Name"]]
        yield offset, name, row[column["Bits"]], row[column["Field"]], row[column["Reset"]]


# Header values
dump = {}
fields = {}
for line in open(sys.argv[1]):
    kind, name, field, value = line.split()
    if kind == "field":
        fields[(name, field)] = int(value, 16)
    else:
        dump[(kind, name)] = int(value, 16)

interface = tables(sys.argv[2])
staging = tables(sys.argv[3])
package = open(sys.argv[4], encoding="utf-8").read()
interface_text = open(sys.argv[2], encoding="utf-8").read()


def compare_registers(rows, kind, resets):
    composed = {}
    for offset, name, bits, field, reset in register_rows(rows):
        check(dump.get((kind, name)) == offset, "%s offset 0x%x" % (name, offset))
        if bits != "31:0":
            check(fields.get((name, field)) == bits_mask(bits), "%s.%s bits %s" % (name, field, bits))
        composed[name] = composed.get(name, 0) | (number(reset) << bits_low(bits))
    for name in resets:
        check(dump.get(("reset", name)) == composed.get(name), "%s reset value" % name)


# Register tables
compare_registers(need(interface, "Global registers"), "reg", ["ID", "VERSION", "HWCFG", "STATUS"])
compare_registers(need(interface, "Ring registers"), "ring", ["RING_CFG"])
compare_registers(need(interface, "Context registers"), "ctx", [])

for row in need(interface, "KEY_META[s]")[1:]:
    check(fields.get(("KEY_META", row[1])) == bits_mask(row[0]), "KEY_META.%s bits %s" % (row[1], row[0]))

for kind, pattern in (("meta", r"``KEY_META\[s\]`` is at (0x[0-9a-f]+) \+ (\d+) s"),
                      ("ring", r"Ring r has its registers at (0x[0-9a-f]+) \+ (0x[0-9a-f]+) r"),
                      ("ctx", r"Context c has its registers at (0x[0-9a-f]+) \+ (0x[0-9a-f]+) c")):
    match = re.search(pattern, interface_text)
    check(match is not None, "%s base and stride stated" % kind)
    if match:
        check(dump.get((kind, "base")) == int(match.group(1), 0), "%s base" % kind)
        check(dump.get((kind, "stride")) == int(match.group(2), 0), "%s stride" % kind)

# Codes, in the header and in ipk_pkg
def camel(name):
    return "".join(part.capitalize() for part in re.split(r"[_-]", name))


def enum(type_name):
    match = re.search(r"typedef enum logic \[7:0\] \{([^{}]*)\}\s*%s;" % type_name, package, re.S)
    check(match is not None, "enum %s in ipk_pkg" % type_name)
    if not match:
        return {}
    return {name: int(value, 16) for name, value in re.findall(r"(\w+)\s*=\s*8'h([0-9a-fA-F]+)", match.group(1))}


for caption, kind, type_name, prefix in (("Opcodes (ipk_pkg::job_op_e)", "op", "job_op_e", "Op"),
                                         ("Curve IDs (ipk_pkg::curve_id_e)", "curve", "curve_id_e", "Curve"),
                                         ("Status (ipk_pkg::status_e)", "status", "status_e", "Status")):
    rows = need(interface, caption)
    values = enum(type_name)
    for row in rows[1:]:
        code = int(row[0], 16)
        check(dump.get((kind, row[1])) == code, "%s %s header code" % (kind, row[1]))
        check(values.get(prefix + camel(row[1])) == code, "%s %s package code" % (kind, row[1]))
    check(len(values) == len(rows) - 1, "%s has exactly the documented codes" % type_name)

# Descriptor and completion record
for caption, kind, flags in (("Descriptor", "desc", "DESC_FLAGS"), ("Completion record", "cpl", "CPL_BYTE7")):
    rows = need(interface, caption)
    for row in rows[1:]:
        byte, bits, field = row[0], row[1], row[2]
        if not field:
            continue
        start = int(byte.split()[0])
        if (kind, field) in dump:
            check(dump[(kind, field)] == start, "%s %s byte %d" % (kind, field, start))
        if (kind, "struct:%s" % field) in dump:
            check(dump[(kind, "struct:%s" % field)] == start, "%s struct %s offset" % (kind, field))
        if (flags, field) in fields:
            check(fields[(flags, field)] == bits_mask(bits), "%s %s bits %s" % (kind, field, bits))
check(dump.get(("desc", "size")) == 64, "descriptor struct is 64 bytes")
check(dump.get(("cpl", "size")) == 16, "completion struct is 16 bytes")

for row in need(interface, "Curve table header word")[1:]:
    if row[1]:
        check(fields.get(("CURVE_HEADER", row[1])) == bits_mask(row[0]), "curve header %s bits %s" % (row[1], row[0]))

# Staging layout against ipk_pkg
params = {name: int(value) for name, value in re.findall(r"localparam stage_addr_t (\w+) = (\d+);", package)}
for row in need(staging, "Bank layout")[1:]:
    if row[1]:
        check(params.get(row[1]) == int(row[0].split()[0]), "%s at word %s" % (row[1], row[0]))

widths = {"context_id_t": 4, "key_slot_t": 5, "curve_id_e": 8, "job_op_e": 8, "word_count_t": 4}


def struct_fields(type_name):
    match = re.search(r"typedef struct packed \{([^{}]*)\}\s*%s;" % type_name, package, re.S)
    check(match is not None, "struct %s in ipk_pkg" % type_name)
    if not match:
        return {}
    members = []
    for member_type, name in re.findall(r"^\s*(logic\s*\[\d+:\d+\]|\w+)\s+(\w+);", match.group(1), re.M):
        width = re.match(r"logic\s*\[(\d+):(\d+)\]", member_type)
        members.append((name, int(width.group(1)) - int(width.group(2)) + 1 if width else widths.get(member_type, 0)))
    result = {}
    top = sum(width for _, width in members)
    check(top == 64, "%s is 64 bits" % type_name)
    for name, width in members:
        top -= width
        result[name] = "%d:%d" % (top + width - 1, top) if width > 1 else "%d" % top
    return result


for caption, type_name in (("Job word, word 0", "stage_job_word_t"), ("Size word, word 1", "stage_size_word_t")):
    layout = struct_fields(type_name)
    for row in need(staging, caption)[1:]:
        check(layout.get(row[1]) == row[0], "%s.%s at bits %s" % (type_name, row[1], row[0]))

print("%d passed, %d failed" % (passed, failed))
sys.exit(1 if failed else 0)
