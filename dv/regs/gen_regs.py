#!/usr/bin/env python3
"""Build the register testbench's field table from the register tables of
the interface specification (reStructuredText list-tables)."""

import argparse
import ast
import re
import sys

ACCESS = ("RW", "RO", "W1C", "WS", "WC")


def list_tables(text):
    lines = text.splitlines()
    tables = []
    i = 0
    while i < len(lines):
        if lines[i].strip().startswith(".. list-table::"):
            title = lines[i].split("::", 1)[1].strip()
            rows = []
            cell = None
            i += 1
            while i < len(lines):
                line = lines[i]
                if line.strip() and not line.startswith("   "):
                    break
                stripped = line.strip()
                if stripped.startswith("* -"):
                    rows.append([])
                    cell = stripped[3:].strip()
                    rows[-1].append(cell)
                elif stripped.startswith("- ") or stripped == "-":
                    rows[-1].append(stripped[1:].strip())
                elif stripped.startswith(":"):
                    pass
                elif stripped and rows:
                    rows[-1][-1] = (rows[-1][-1] + " " + stripped).strip()
                i += 1
            tables.append((title, rows))
        else:
            i += 1
    return tables


def number(text):
    text = text.strip()
    return int(text, 0)


def offsets(text, indices):
    """An offset cell, either a number or base + step * i over a register array:
    n over the zones, any other letter over the entries of the register's own
    reset table."""
    text = text.replace(" ", "")
    found = re.fullmatch(r"(0x[0-9A-Fa-f]+)\+(0x[0-9A-Fa-f]+|\d+)\*([a-z])", text)
    if found:
        base = int(found.group(1), 0)
        step = int(found.group(2), 0)
        letter = found.group(3)
        if letter == "n":
            span = range(16)
        elif indices is None:
            sys.exit("offset %s has no reset table to count its entries" % text)
        else:
            span = sorted(indices)
        return [(base + step * i, i, letter) for i in span]
    return [(int(text, 0), None, None)]


def bits(text):
    parts = text.split(":")
    msb = int(parts[0])
    lsb = int(parts[1]) if len(parts) > 1 else msb
    return msb, lsb


def cfg_path(description, n, letter):
    """The field's place in regs_cfg (cfg.) or in regs_hdr_cfg (hdr.)."""
    found = re.search(r"``((?:cfg|hdr)\.[^`]+)``", description)
    if not found:
        return ""
    path = found.group(1)
    if n is not None:
        path = path.replace("[%s]" % letter, "[%d]" % n)
    return path


def reset_tables(tables):
    """Per-entry reset values, from the tables titled "Reset values of REGISTER"."""
    found = {}
    for title, rows in tables:
        named = re.fullmatch(r"Reset values of (\w+)", title)
        if not named or not rows:
            continue
        if len(rows[0]) != 2:
            sys.exit("reset table of %s must have two columns" % named.group(1))
        found[named.group(1)] = {int(row[0]): number(row[1]) for row in rows[1:]}
    return found


def collect(text):
    fields = []
    events = []
    limits = []
    tables = list_tables(text)
    resets = reset_tables(tables)
    for _title, rows in tables:
        if not rows:
            continue
        header = [h.lower() for h in rows[0]]
        body = rows[1:]
        if header[:3] == ["register", "field", "applied"]:
            for row in body:
                cell = dict(zip(header, row))
                limits.append(cell)
            continue
        if header[:2] == ["bit", "event"]:
            for row in body:
                counter = row[2] if row[2].lower() != "none" else ""
                events.append((int(row[0]), row[1], counter))
            continue
        if "offset" not in header or "access" not in header:
            continue
        has_field = "field" in header
        register = ""
        places = []
        for row in body:
            cell = dict(zip(header, row))
            if cell["offset"]:
                register = cell["register"]
                places = offsets(cell["offset"], resets.get(register))
            name = cell["field"] if has_field else register
            msb, lsb = bits(cell["bits"])
            access = cell["access"]
            if access not in ACCESS:
                sys.exit("unknown access type %r" % access)
            commit = cell.get("commit", "immediate" if access != "RO" else "n/a")
            if commit not in ("immediate", "n/a", "shadowed", "HDR"):
                sys.exit("unknown commit %r" % commit)
            description = cell.get("description", cell.get("counts", ""))
            for offset, n, letter in places:
                label = register if n is None else "%s%d" % (register, n)
                if cell["reset"] == "see below":
                    if register not in resets or n not in resets[register]:
                        sys.exit("no reset value of %s" % label)
                    reset = resets[register][n]
                else:
                    reset = number(cell["reset"])
                path = cfg_path(description, n, letter)
                if (commit == "HDR") != path.startswith("hdr."):
                    sys.exit("%s.%s: an HDR commit field must name its hdr. place" % (label, name))
                fields.append(
                    {
                        "offset": offset,
                        "register": label,
                        "base": register,
                        "field": name,
                        "msb": msb,
                        "lsb": lsb,
                        "access": access,
                        "reset": reset,
                        "shadowed": commit == "shadowed",
                        "hdr": commit == "HDR",
                        "cfg": path,
                    }
                )
    return fields, events, limits


def field_index(fields, register, name):
    for index, f in enumerate(fields):
        if f["register"] == register and f["field"] == name:
            return index
    sys.exit("limit names unknown field %s.%s" % (register, name))


class Bound:
    """A bound cell as a SystemVerilog expression over the field values v[]."""

    def __init__(self, fields, text):
        self.fields = fields
        self.refs = []
        self.sv = self.convert(ast.parse(text, mode="eval").body) if text else ""

    def convert(self, node):
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return "32'd%d" % node.value
        if isinstance(node, ast.Attribute) and isinstance(node.value, ast.Name):
            index = field_index(self.fields, node.value.id, node.attr)
            if index not in self.refs:
                self.refs.append(index)
            return "v[%d]" % index
        if isinstance(node, ast.Call) and getattr(node.func, "id", "") == "ceil":
            inner = node.args[0]
            if len(node.args) != 1 or not isinstance(inner, ast.BinOp) \
                    or not isinstance(inner.op, ast.Div):
                sys.exit("ceil takes one quotient")
            left = self.convert(inner.left)
            right = self.convert(inner.right)
            return "((%s + %s - 32'd1) / %s)" % (left, right, right)
        if isinstance(node, ast.BinOp):
            ops = {ast.Add: "+", ast.Sub: "-", ast.Mult: "*"}
            if type(node.op) not in ops:
                sys.exit("unsupported operator in a bound")
            return "(%s %s %s)" % (self.convert(node.left), ops[type(node.op)],
                                   self.convert(node.right))
        if isinstance(node, ast.Compare) and len(node.ops) == 1:
            ops = {ast.Lt: "<", ast.LtE: "<=", ast.Gt: ">", ast.GtE: ">=",
                   ast.Eq: "==", ast.NotEq: "!="}
            return "32'(%s %s %s)" % (self.convert(node.left), ops[type(node.ops[0])],
                                      self.convert(node.comparators[0]))
        sys.exit("unsupported bound %s" % ast.dump(node))


def limit_targets(fields, register, name):
    """The fields a limit row applies to, one per zone for a zone register."""
    found = [i for i, f in enumerate(fields) if f["register"] == register and f["field"] == name]
    if not found:
        found = [i for i, f in enumerate(fields) if f["base"] == register and f["field"] == name]
    if not found:
        sys.exit("limit names unknown field %s.%s" % (register, name))
    return found


def step_cell(text):
    """A step, rounding down, or up to one below a multiple when marked up."""
    if not text:
        return 1, False
    parts = [part.strip() for part in text.split(",")]
    if len(parts) == 2 and parts[1] == "up":
        return number(parts[0]), True
    if len(parts) != 1:
        sys.exit("unknown step %r" % text)
    return number(parts[0]), False


def limit_rows(fields, limits):
    rows = []
    for cell in limits:
        for index in limit_targets(fields, cell["register"], cell["field"]):
            rows.append(limit_row(fields, cell, index))
    return rows


def limit_row(fields, cell, index):
    applied = cell["applied"]
    if applied not in ("write", "commit"):
        sys.exit("unknown limit time %r" % applied)
    lowest = Bound(fields, cell["lowest"])
    highest = Bound(fields, cell["highest"])
    step, up = step_cell(cell.get("step", ""))
    if applied == "write" and (lowest.refs or highest.refs):
        sys.exit("a write limit cannot name another field")
    refs = lowest.refs + [r for r in highest.refs if r not in lowest.refs]
    if len(refs) > 2:
        sys.exit("a limit names more than two fields")
    return {"index": index, "commit": applied == "commit", "lowest": lowest.sv,
            "highest": highest.sv, "step": step, "up": up,
            "refs": refs + [-1] * (2 - len(refs))}


def write_limit_sv(fields, rows, out):
    out.write("localparam int LIMIT_COUNT = %d;\n\n" % len(rows))
    out.write("function automatic void spec_limits(ref limit_t table_out[$]);\n")
    for row in rows:
        f = fields[row["index"]]
        out.write("  table_out.push_back('{%d, \"%s\", \"%s\", 1'b%d, %d, %d});\n"
                  % (row["index"], f["register"], f["field"], 1 if row["commit"] else 0,
                     row["refs"][0], row["refs"][1]))
    out.write("endfunction\n\n")

    def body(row, indent):
        target = "v[%d]" % row["index"]
        text = ""
        if row["lowest"]:
            text += "%sif (%s < %s) %s = %s;\n" % (indent, target, row["lowest"], target,
                                                 row["lowest"])
        if row["highest"]:
            text += "%sif (%s > %s) %s = %s;\n" % (indent, target, row["highest"], target,
                                                 row["highest"])
        if row["step"] > 1 and row["up"]:
            text += "%s%s = %s - %s %% 32'd%d + 32'd%d;\n" % (
                indent, target, target, target, row["step"], row["step"] - 1)
        elif row["step"] > 1:
            text += "%s%s = %s - %s %% 32'd%d;\n" % (indent, target, target, target, row["step"])
        return text

    out.write("// limits applied when a field is written, on the field values by index\n")
    out.write("function automatic void write_limits(int index, ref logic [31:0] v[FIELD_COUNT]);\n")
    out.write("  case (index)\n")
    for row in rows:
        if row["commit"]:
            continue
        out.write("    %d: begin\n" % row["index"])
        out.write(body(row, "      "))
        out.write("    end\n")
    out.write("    default: ;\n")
    out.write("  endcase\n")
    out.write("endfunction\n\n")
    out.write("// limits applied by the commit, in table order\n")
    out.write("function automatic void commit_limits(ref logic [31:0] v[FIELD_COUNT]);\n")
    for row in rows:
        if row["commit"]:
            out.write(body(row, "  "))
    out.write("endfunction\n\n")


def write_sv(fields, events, limits, out):
    counters = {}
    for f in fields:
        if f["access"] == "WC":
            counters[f["register"]] = f["offset"]
    out.write("// generated by dv/regs/gen_regs.py from the register tables\n\n")
    out.write("localparam int FIELD_COUNT = %d;\n" % len(fields))
    out.write("localparam int EVENT_COUNT = %d;\n\n" % len(events))
    out.write("function automatic void spec_fields(ref field_t table_out[$]);\n")
    for f in fields:
        out.write(
            "  table_out.push_back('{12'h%03x, \"%s\", \"%s\", %d, %d, ACC_%s, "
            "32'h%08x, 1'b%d, 1'b%d, \"%s\"});\n"
            % (
                f["offset"],
                f["register"],
                f["field"],
                f["msb"],
                f["lsb"],
                f["access"],
                f["reset"],
                1 if f["shadowed"] else 0,
                1 if f["hdr"] else 0,
                f["cfg"],
            )
        )
    out.write("endfunction\n\n")
    out.write("function automatic void spec_events(ref event_t table_out[$]);\n")
    for bit, name, counter in events:
        offset = counters.get(counter, -1)
        if counter and offset < 0:
            sys.exit("event %s names unknown counter %s" % (name, counter))
        out.write(
            "  table_out.push_back('{%d, \"%s\", 1'b%d, 12'h%03x});\n"
            % (bit, name, 1 if counter else 0, max(offset, 0))
        )
    out.write("endfunction\n\n")
    write_limit_sv(fields, limit_rows(fields, limits), out)
    out.write("// active copy of a field, by its index in the table\n")
    out.write("function automatic logic [31:0] cfg_value(egb_pkg::egb_cfg_t cfg, int index);\n")
    out.write("  case (index)\n")
    for index, f in enumerate(fields):
        if not f["cfg"] or f["hdr"]:
            continue
        path = f["cfg"]
        out.write("    %d: return 32'(%s);\n" % (index, path))
    out.write("    default: return 32'hxxxxxxxx;\n")
    out.write("  endcase\n")
    out.write("endfunction\n\n")
    out.write("// merge settings of a field, by its index in the table\n")
    out.write("function automatic logic [31:0] hdr_value(egb_pkg::egb_hdr_cfg_t hdr, int index);\n")
    out.write("  case (index)\n")
    for index, f in enumerate(fields):
        if not f["hdr"]:
            continue
        out.write("    %d: return 32'(%s);\n" % (index, f["cfg"]))
    out.write("    default: return 32'hxxxxxxxx;\n")
    out.write("  endcase\n")
    out.write("endfunction\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("spec")
    parser.add_argument("output")
    args = parser.parse_args()
    with open(args.spec, encoding="utf-8") as handle:
        fields, events, limits = collect(handle.read())
    if not fields or not events or not limits:
        sys.exit("no register, event or limit table found in %s" % args.spec)
    with open(args.output, "w", encoding="utf-8") as out:
        write_sv(fields, events, limits, out)
    print("gen_regs: %d fields, %d events, %d limits" % (len(fields), len(events), len(limits)))


if __name__ == "__main__":
    main()
