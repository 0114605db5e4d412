#!/usr/bin/env python3
"""Signal lists of the elaborated ipk_top for the activity trace and the control-trace hash."""

import argparse
import json
import re
import sys
import threading

# Operand and result values, scalar shares and compare results are data. Every other
# port field is control and goes into the hash.
DATA_TYPES = {"chunk_t", "word_t", "elem_t", "alu_flags_t", "ipk_pkg::alu_flags_t"}
DATA_MEMBERS = {"share0", "share1"}

# Registers of the core's control blocks that hold data. A name that ends in a dot covers
# every register below that instance, any other names one register. Registers of these blocks
# that are not listed are hashed, with their word_t and chunk_t fields and the scalar shares of
# their struct fields left out as for the ports.
STATE_BLOCKS = ("u_seq", "u_chk", "u_proto")
DATA_REGISTERS = (
    # Scalar register: the two share banks, the shares of k from a prepared load, and the
    # inversion exponents p - 2 and n - 2
    "u_proto.u_scalar.share0_q",
    "u_proto.u_scalar.share1_q",
    "u_proto.u_scalar.key0_q",
    "u_proto.u_scalar.key1_q",
    "u_proto.u_scalar.exponent_p_q",
    "u_proto.u_scalar.exponent_n_q",
    # Scalar blinding: the random t and offset X, and the shifted-out bit and carry of the
    # word-serial sum t h n + X
    "u_proto.u_scalar.blind_q",
    "u_proto.u_scalar.offset_q",
    "u_proto.u_scalar.offset_shift_q",
    "u_proto.u_scalar.shift_q",
    "u_proto.u_scalar.carry_q",
    # Masked pass over k: fresh mask bits, the shared carry, borrow and nonzero chains, their
    # shares at the last step and the masked cross terms
    "u_proto.u_scalar.fresh_q",
    "u_proto.u_scalar.carry_share_q",
    "u_proto.u_scalar.sum_carry_q",
    "u_proto.u_scalar.order_borrow_q",
    "u_proto.u_scalar.nonzero_q",
    "u_proto.u_scalar.final_borrow_q",
    "u_proto.u_scalar.final_nonzero_q",
    "u_proto.u_scalar.sum_cross_q",
    "u_proto.u_scalar.sum_carry_cross_q",
    "u_proto.u_scalar.carry_cross_q",
    "u_proto.u_scalar.borrow_cross_q",
    "u_proto.u_scalar.nonzero_cross_q",
    # Copy engine operand words and compare flags, and the staging RAM
    "u_proto.u_copy.modulus_q",
    "u_proto.u_copy.previous_q",
    "u_proto.u_copy.less_q",
    "u_proto.u_copy.nonzero_q",
    "u_proto.u_stage.u_ram.",
)

# Instances below the core's own instances whose ports are hashed too
PORT_BLOCKS = ("u_proto.u_scalar",)

CORE_PATH = re.compile(r"^(g_core\[\d+\]\.u_core)\.(.*)$")


def fail(message):
    print("trace_signals: " + message, file=sys.stderr)
    sys.exit(1)


def verilator_scope(top, path):
    """g_core[0].u_core.u_rf.g_entry[3] -> TOP.ipk_top.g_core[0].u_core.u_rf.g_entry[3], as Verilator's symbol table names it"""
    return "TOP." + top + ("." + path if path else "")


def split_variable(path):
    if "." in path:
        scope, name = path.rsplit(".", 1)
    else:
        scope, name = "", path
    if "[" in name:
        fail("register name with an index: " + path)
    return scope, name


FLOP_TYPES = {"$dff", "$dffe", "$adff", "$adffe", "$aldff", "$aldffe", "$sdff", "$sdffe", "$sdffce", "$dffsr",
              "$dffsre"}
LATCH_TYPES = {"$dlatch", "$adlatch", "$dlatchsr"}


def read_registers(file_name, top):
    """Named wires driven by flip-flops and latches, and memories with a write port, after proc."""
    with open(file_name) as handle:
        design = json.load(handle)
    if top not in design["modules"] or len(design["modules"]) != 1:
        fail("expected the flattened module %s in %s" % (top, file_name))
    module = design["modules"][top]
    owner = {}
    for name, net in module["netnames"].items():
        if net.get("hide_name"):
            continue
        for bit in net["bits"]:
            if isinstance(bit, int):
                owner.setdefault(bit, set()).add(name)

    found = {}
    for cell_name, cell in module["cells"].items():
        kind = cell["type"]
        if kind in FLOP_TYPES or kind in LATCH_TYPES:
            names = set()
            for bit in cell["connections"]["Q"]:
                names |= owner.get(bit, set())
            if len(names) != 1:
                fail("%s %s drives %d named wires" % (kind, cell_name, len(names)))
            found.setdefault(names.pop(), "flop" if kind in FLOP_TYPES else "latch")
        elif kind in ("$memwr", "$memwr_v2"):
            memory = cell["parameters"]["MEMID"].lstrip("\\")
            found.setdefault(memory, "memory")
    return found


class Types:
    def __init__(self, tree):
        self.nodes = {}
        self._index(tree)

    def _index(self, node):
        stack = [node]
        while stack:
            item = stack.pop()
            if isinstance(item, dict):
                if "addr" in item:
                    self.nodes.setdefault(item["addr"], item)
                stack.extend(item.values())
            elif isinstance(item, list):
                stack.extend(item)

    def node(self, address):
        if address not in self.nodes:
            fail("type %s not in the Verilator tree" % address)
        return self.nodes[address]

    def resolve(self, address):
        """Follows references to the underlying type and collects the type names on the way."""
        names = set()
        node = self.node(address)
        for _ in range(32):
            kind = node["type"]
            if node.get("name"):
                names.add(node["name"])
            if kind in ("REFDTYPE", "PARAMTYPEDTYPE", "TYPEDEF", "MEMBERDTYPE"):
                target = node.get("refDTypep")
                if target not in self.nodes:
                    target = node.get("dtypep")
                if target == node["addr"] or target not in self.nodes:
                    fail("cannot resolve type " + node["addr"])
                node = self.nodes[target]
                continue
            return node, names
        fail("type reference loop at " + address)

    def width(self, node):
        kind = node["type"]
        if kind == "BASICDTYPE":
            keyword = node.get("keyword", "logic")
            if "range" in node:
                left, right = (int(x) for x in node["range"].split(":"))
                return abs(left - right) + 1
            return {"int": 32, "integer": 32, "shortint": 16, "longint": 64, "byte": 8}.get(keyword, 1)
        if kind == "ENUMDTYPE":
            return self.width(self.resolve(node["refDTypep"])[0])
        if kind == "STRUCTDTYPE":
            if not node.get("packed"):
                fail("unpacked struct " + node.get("name", ""))
            return sum(self.width(self.resolve(member["addr"])[0]) for member in node["membersp"])
        if kind == "PACKARRAYDTYPE":
            left, right = (int(x) for x in node["declRange"].strip("[]").split(":"))
            return (abs(left - right) + 1) * self.width(self.resolve(node["refDTypep"])[0])
        fail("no width rule for %s %s" % (kind, node.get("name", "")))

    def fields(self, address, base, path, names=frozenset()):
        """Control fields of a packed type as (lsb, width, path), and the data fields left out."""
        node, found = self.resolve(address)
        found |= names
        if found & DATA_TYPES or path.rsplit(".", 1)[-1] in DATA_MEMBERS:
            return [], [(base, self.width(node), path)]
        if node["type"] != "STRUCTDTYPE":
            return [(base, self.width(node), path)], []
        control, data = [], []
        for member in node["membersp"]:
            lsb = base + int(member.get("lsb", "0"))
            more_control, more_data = self.fields(member["addr"], lsb, path + "." + member["name"])
            control += more_control
            data += more_data
        return control, data


def element_type(types, variable):
    """Element type of a variable and the number of unpacked elements."""
    node = types.node(variable["dtypep"])
    elements = 1
    while node["type"] == "UNPACKARRAYDTYPE":
        left, right = (int(x) for x in node["declRange"].strip("[]").split(":"))
        elements *= abs(left - right) + 1
        node = types.node(node["refDTypep"])
    return node["addr"], elements


def elaborated_core(tree):
    cores = [module for module in tree["modulesp"] if module["type"] == "MODULE" and module.get("origName") == "ipk_core"]
    if len(cores) != 1:
        fail("expected one elaborated ipk_core, found %d" % len(cores))
    return cores[0]


def instance_module(types, core, path):
    """Module of the instance at a path below ipk_core, such as u_proto.u_random."""
    module = core
    for name in path.split(".") if path else []:
        cells = [item for item in module["stmtsp"] if item["type"] == "CELL" and item["name"] == name]
        if len(cells) != 1:
            fail("instance %s not found below ipk_core" % path)
        module = types.node(cells[0]["modp"])
    return module


def variable_fields(types, module, name, path):
    """Control and data fields of one variable of a module."""
    variables = [item for item in module["stmtsp"] if item["type"] == "VAR" and item["name"] == name]
    if len(variables) != 1:
        fail("variable %s not found in the elaborated design" % path)
    address, _ = element_type(types, variables[0])
    names = frozenset([variables[0].get("dtypeName", "")])
    return types.fields(address, 0, name, names)


def module_at(types, top, path):
    """Source module name of the instance that holds a variable, such as ipk_rf for
    g_core[0].u_core.u_rf.g_entry[3].g_word[1]; generate blocks stay in their module."""
    module = top
    items = top["stmtsp"]
    for name in path.split(".") if path else []:
        found = [item for item in items if item["type"] in ("CELL", "GENBLOCK") and item["name"] == name]
        if len(found) != 1:
            fail("instance %s not found below %s" % (path, top.get("origName")))
        if found[0]["type"] == "CELL":
            module = types.node(found[0]["modp"])
            items = module["stmtsp"]
        else:
            items = found[0].get("itemsp", [])
    return module.get("origName", module["name"])


def listed(name, entry):
    return name.startswith(entry) if entry.endswith(".") else name == entry


def core_port_fields(tree, types):
    core = elaborated_core(tree)

    blocks = [("", core)]
    for statement in core["stmtsp"]:
        if statement["type"] == "CELL":
            blocks.append((statement["name"], types.node(statement["modp"])))
    if len(blocks) < 7:
        fail("ipk_core has only %d instances" % (len(blocks) - 1))
    for path in PORT_BLOCKS:
        blocks.append((path, instance_module(types, core, path)))

    control, data = [], []
    for instance, module in blocks:
        for variable in module["stmtsp"]:
            if variable["type"] != "VAR" or variable.get("varType") != "PORT":
                continue
            if variable["name"] in ("clk_i", "rst_ni"):
                continue
            address, elements = element_type(types, variable)
            names = frozenset([variable.get("dtypeName", "")])
            fields, left_out = types.fields(address, 0, variable["name"], names)
            scope = "u_core" + ("." + instance if instance else "")
            for lsb, width, path in fields:
                control.append((scope, variable["name"], lsb, width, "port " + path))
            for lsb, width, path in left_out:
                data.append((scope, variable["name"], lsb, width, "port " + path))
    return control, data


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, help="Yosys JSON of the flattened design after proc")
    parser.add_argument("--top", default="ipk_top")
    parser.add_argument("--tree", help="Verilator --json-only tree, for the control list of ipk_top")
    parser.add_argument("--registers-out", required=True)
    parser.add_argument("--control-out")
    parser.add_argument("--vlt-out", help="Verilator configuration that makes every listed variable public")
    args = parser.parse_args()

    # Variables of unnamed blocks get generated names in the netlist and none that the model's
    # symbol table knows, so they are listed as comments
    registers = []
    unnamed = []
    for wire, kind in read_registers(args.netlist, args.top).items():
        if "$" in wire:
            unnamed.append(wire)
            continue
        scope, name = split_variable(wire)
        registers.append((verilator_scope(args.top, scope), name, kind, wire))
    if not registers:
        fail("no registers found")
    registers.sort()
    with open(args.registers_out, "w") as out:
        out.write("# scope\tvariable\tkind\tname in the elaborated design, from trace_signals.py\n")
        for scope, name, kind, wire in registers:
            out.write("%s\t%s\t%s\t%s\n" % (scope, name, kind, wire))
        for wire in sorted(unnamed):
            out.write("# in an unnamed block, not traced: %s\n" % wire)

    if not args.tree:
        print("trace_signals: %d registers" % len(registers))
        return
    with open(args.tree) as handle:
        tree = json.load(handle)
    types = Types(tree)
    core = elaborated_core(tree)
    control, data = core_port_fields(tree, types)

    # State registers of core 0, named relative to the core
    state = []
    left_out = []
    for _, _, kind, wire in registers:
        match = CORE_PATH.match(wire)
        if not match or not match.group(1).startswith("g_core[0]"):
            continue
        inside = match.group(2)
        if not inside.startswith(tuple(block + "." for block in STATE_BLOCKS)):
            continue
        if any(listed(inside, entry) for entry in DATA_REGISTERS):
            left_out.append(inside)
            continue
        scope, name = split_variable("u_core." + inside)
        module = instance_module(types, core, scope[len("u_core."):] if "." in scope else "")
        fields, data_fields = variable_fields(types, module, name, inside)
        for lsb, width, what in fields:
            state.append((scope, name, lsb, width, "%s %s" % (kind, what)))
        for lsb, width, what in data_fields:
            data.append((scope, name, lsb, width, "%s %s" % (kind, what)))
    for entry in DATA_REGISTERS:
        if not any(listed(name, entry) for name in left_out):
            fail("data register %s not found in the elaborated design" % entry)
    if not state:
        fail("no state registers found")

    with open(args.control_out, "w") as out:
        out.write("# scope below g_core[N]\tvariable\tlsb\twidth (0: every bit)\tcontrol or data\twhat, from trace_signals.py\n")
        for scope, name, lsb, width, what in control:
            out.write("%s\t%s\t%d\t%d\tcontrol\t%s\n" % (scope, name, lsb, width, what))
        for scope, name, lsb, width, what in state:
            out.write("%s\t%s\t%d\t%d\tcontrol\t%s\n" % (scope, name, lsb, width, what))
        for scope, name, lsb, width, what in data:
            out.write("%s\t%s\t%d\t%d\tdata\t%s\n" % (scope, name, lsb, width, what))
        for name in left_out:
            out.write("# data register, not hashed: u_core.%s\n" % name)
    if args.vlt_out:
        tops = [module for module in tree["modulesp"] if module["type"] == "MODULE" and module.get("origName") == args.top]
        if len(tops) != 1:
            fail("expected one elaborated %s, found %d" % (args.top, len(tops)))
        public = set()
        for _, name, _, wire in registers:
            public.add((module_at(types, tops[0], split_variable(wire)[0]), name))
        for scope, name, _, _, _ in control + state + data:
            public.add((module_at(types, tops[0], "g_core[0]." + scope), name))
        with open(args.vlt_out, "w") as out:
            out.write("`verilator_config\n// Variables of the activity trace and the control trace, from trace_signals.py\n")
            for module, name in sorted(public):
                out.write('public_flat_rd -module "%s" -var "%s"\n' % (module, name))

    print("trace_signals: %d registers, %d control port fields, %d state register fields, %d data fields and "
          "%d data registers left out" % (len(registers), len(control), len(state), len(data), len(left_out)))


if __name__ == "__main__":
    # Verilator's tree nests deeply, so it is parsed on a thread with a large stack
    sys.setrecursionlimit(1000000)
    threading.stack_size(512 * 1024 * 1024)
    outcome = []

    def run():
        try:
            main()
            outcome.append(0)
        except SystemExit as stop:
            outcome.append(stop.code if isinstance(stop.code, int) else 1)
        except BaseException:
            import traceback
            traceback.print_exc()
            outcome.append(1)

    worker = threading.Thread(target=run)
    worker.start()
    worker.join()
    sys.exit(outcome[0] if outcome else 1)
