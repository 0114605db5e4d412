#!/usr/bin/env python3
"""Compare the register header, the package codes and the staging layout with the tables of the documents, in both directions."""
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
shifts = {}
table_words = {}
blocks = {}
digest_words = {}
irq_bits = {}
for line in open(sys.argv[1]):
    kind, name, field, value = line.split()
    if kind == "field":
        fields[(name, field)] = int(value, 16)
    elif kind == "shift":
        shifts[(name, field)] = int(value, 16)
    elif kind == "table":
        table_words[(name, field)] = int(value, 16)
    elif kind == "block":
        blocks[(name, tuple(int(size) for size in field.split(",")))] = int(value, 16)
    elif kind == "irq":
        irq_bits[int(field)] = int(value, 16)
    elif kind == "digest":
        digest_words[int(field)] = int(value, 16)
    else:
        dump[(kind, name)] = int(value, 16)

# Every register and field the header defines must also be in a document table
documented = set()

interface = tables(sys.argv[2])
staging = tables(sys.argv[3])
package = open(sys.argv[4], encoding="utf-8").read()
interface_text = open(sys.argv[2], encoding="utf-8").read()


def compare_registers(rows, kind, resets):
    composed = {}
    for offset, name, bits, field, reset in register_rows(rows):
        documented.add((kind, name))
        documented.add((name, field))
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
    documented.add(("KEY_META", row[1]))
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
        documented.add((flags, field))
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
        documented.add(("CURVE_HEADER", row[1]))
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

# The other direction: nothing in the header that the documents leave out
for kind, name in dump:
    if kind in ("reg", "ring", "ctx") and name not in ("base", "stride"):
        check((kind, name) in documented, "%s in a register table of the interface" % name)
for name, field in fields:
    check((name, field) in documented, "%s.%s in a table of the interface" % (name, field))

# Shifts against the lowest bit of their field
for (name, field), shift in shifts.items():
    mask = fields.get((name, field), 0)
    check(mask != 0 and shift == (mask & -mask).bit_length() - 1, "%s.%s shift %d" % (name, field, shift))
check(len(shifts) == len([line for line in open(sys.argv[1]) if line.startswith("shift ")]), "one shift a field")


def row_text(caption, name, field):
    """Description of one field of a register table, with the offset and name carried down."""
    rows = interface.get(caption, [[]])
    column = {title: index for index, title in enumerate(rows[0])}
    current = None
    for row in rows[1:]:
        current = row[column["Name"]] or current
        if current == name and row[column["Field"]] == field:
            return row[column["Description"]], row[column["Reset"]]
    check(False, "%s.%s described" % (name, field))
    return "", ""


def const(name):
    return dump.get(("const", name))


# Counts against the reset value of HWCFG
for name, field in (("NUM_CORES", "CORES"), ("NUM_RINGS", "RINGS"), ("NUM_CONTEXTS", "CONTEXTS"),
                    ("NUM_KEY_SLOTS", "SLOTS")):
    check(const(name) == number(row_text("Global registers", "HWCFG", field)[1]), "%s against HWCFG.%s" % (name, field))

text = row_text("Global registers", "KEY_CMD", "CMD")[0]
match = re.search(r"(\d) zeroize slot, (\d) zeroize all", text)
check(match is not None and const("KEY_CMD_ZEROIZE_SLOT") == int(match.group(1))
      and const("KEY_CMD_ZEROIZE_ALL") == int(match.group(2)), "KEY_CMD codes")

text = row_text("Ring registers", "RING_STATE", "ERR_CAUSE")[0]
match = re.search(r"(\d) none, (\d) ring or queue outside the window, (\d) completion write failed", text)
check(match is not None and [const("RING_CAUSE_NONE"), const("RING_CAUSE_WINDOW"), const("RING_CAUSE_CQ_WRITE")]
      == [int(group) for group in match.groups()], "ERR_CAUSE codes")

text = row_text("Ring registers", "RING_CFG", "SIZE")[0]
match = re.search(r"(\d+) to (\d+)", text)
check(match is not None and [const("RING_SIZE_MIN"), const("RING_SIZE_MAX")] == [int(group) for group in match.groups()],
      "RING_CFG.SIZE range")

match = re.search(r'"(\d) prime, (\d) binary, (\d) twisted Edwards over GF\(p\)"', interface_text)
check(match is not None and [const("FIELD_PRIME"), const("FIELD_BINARY"), const("FIELD_EDWARDS")]
      == [int(group) for group in match.groups()],
      "curve header FIELD codes")

check(const("MAX_WORDS") == 9 and re.search(r'"LOADED", "table in memory", "2 to 9", "2 to 9"', interface_text) is not None,
      "word counts of a loaded curve")
check(const("DESC_BYTES") == 64 and "A descriptor is 64 bytes" in interface_text, "descriptor size")
check(const("CPL_BYTES") == 16 and "A completion record is 16 bytes" in interface_text, "completion record size")
slot_bits = [row[1] for row in interface.get("Descriptor", [])[1:] if row[2] == "SLOT"]
check(slot_bits != [] and const("DESC_SLOT_MASK") == bits_mask(slot_bits[0]), "descriptor SLOT mask")
digest = [row[3] for row in interface.get("Descriptor", [])[1:] if row[2] == "DIGEST_BITS"]
match = re.search(r"1 to (\d+)$", digest[0]) if digest else None
check(match is not None and const("DESC_DIGEST_BITS_MAX") == int(match.group(1)), "DIGEST_BITS limit")
address_bits = [row[1] for row in interface.get("Descriptor", [])[1:] if row[2] == "OPERAND_ADDR"]
check(address_bits != [] and const("DESC_ADDR_MASK") == bits_mask(address_bits[0]), "descriptor address mask")

# Curve table lengths against the Length row, for every word count
length = [row for row in interface.get("Curve table body, in words after the header", [])[1:] if row[0] == "Length"]
check(length != [], "curve table length row")
if length:
    # An Edwards table has the layout of a prime table
    for column, kind in ((1, "prime"), (2, "binary"), (1, "edwards")):
        terms = re.fullmatch(r"(\d+) \+ (\d+) wp \+ wn", length[0][column])
        check(terms is not None, "%s table length formula" % kind)
        if terms:
            wrong = []
            for (name, sizes), words in sorted(table_words.items()):
                wp, wn = (int(size) for size in sizes.split(","))
                if name == kind and words != int(terms.group(1)) + int(terms.group(2)) * wp + wn:
                    wrong.append((wp, wn))
            check(not wrong, "%s table length%s" % (kind, ", first wrong at wp, wn %s" % (wrong[:1],) if wrong else ""))
check(len(table_words) == 3 * 64, "table lengths in the header dump")

# Base macros against the bases the text states, and one interrupt bit a ring
for name, kind in (("KEY_META_BASE", "meta"), ("RING_BASE", "ring"), ("CTX_BASE", "ctx")):
    check(const(name) == dump.get((kind, "base")), "%s" % name)
check(sorted(irq_bits) == list(range(16)) and all(bit == 1 << ring and bit & fields.get(("IRQ_STATUS", "RING"), 0)
                                                  for ring, bit in irq_bits.items()), "IRQ_RING bit of each ring")

# Block lengths against the end of the last range of the block layout table
def block_end(text, wd, wp, wn, slot):
    """Words of a block such as 'digest [0, wd), d [wd, wd + wn) if from memory'."""
    end = 0
    for start_text, end_text, condition in re.findall(r"\[([^,\]]+), ([^)]+)\)( if from memory)?", text):
        if condition and slot:
            continue
        expression = re.sub(r"(\d+) (w[dpn])", r"\1 * \2", end_text)
        end = max(end, eval(expression, {}, {"wd": wd, "wp": wp, "wn": wn}))
    return end


layouts = {row[0]: row for row in need(interface, "Block layouts in words")[1:]}
for name in sorted({name for name, _ in blocks}):
    operation, _, part = name.partition(".")
    row = layouts.get(operation)
    check(row is not None, "%s in the block layout table" % operation)
    if row:
        text = row[1] if part == "operand" else row[2]
        wrong = [sizes for (other, sizes), words in sorted(blocks.items())
                 if other == name and words != block_end(text, *sizes)]
        check(not wrong, "%s %s block length%s" % (operation, part, ", first wrong at wd, wp, wn, slot %s" % (wrong[:1],) if wrong else ""))
check(len(blocks) > 0, "block lengths in the header dump")
check(len(digest_words) == 576 and all(words == -(-bits // 64) for bits, words in digest_words.items()), "digest words")

# Every macro of the header is printed by the dump, so none is left out of the comparison
dump_source = open(sys.argv[6], encoding="utf-8").read()
printed = set(re.findall(r"\bIPK_\w+", dump_source))
for macro, prefix in (("REG", "IPK_"), ("CONST", "IPK_"), ("RING", "IPK_RING_"), ("CTX", "IPK_CTX_")):
    printed |= {prefix + name for name in re.findall(r"\b%s\((\w+)\)" % macro, dump_source)}
header_text = open(sys.argv[5], encoding="utf-8").read()
for name in re.findall(r"^#define (IPK_\w+)", header_text, re.M):
    if name != "IPK_REGS_H":
        check(name in printed, "%s printed by the dump" % name)

print("%d passed, %d failed" % (passed, failed))
sys.exit(1 if failed else 0)
