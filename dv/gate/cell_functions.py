#!/usr/bin/env python3
"""Replaces every standard cell of a netlist by its Liberty function."""
import argparse
import gzip
import re
import sys

CELL_SUFFIX = "_ASAP7_75t_R"
CONSTANT = re.compile(r"^\d+'[bh]([01])$")


def read_text(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        return handle.read()


def groups(text, kind):
    """Yields (name, body) of every group of one kind at any depth."""
    brace = re.compile(r"[{}]")
    for match in re.finditer(r"\b%s\s*\(\s*([^)]*?)\s*\)\s*\{" % kind, text):
        depth = 1
        position = match.end()
        while depth:
            found = brace.search(text, position)
            depth += 1 if found.group() == "{" else -1
            position = found.end()
        yield match.group(1).strip('"'), text[match.end():position - 1]


def own_attributes(body):
    """Attributes of a group, without those of the groups inside it."""
    flat = []
    depth = 0
    for character in body:
        depth += character == "{"
        if depth == 0:
            flat.append(character)
        depth -= character == "}"
    return dict(re.findall(r"(\w+)\s*:\s*\"?([^\";]*)\"?\s*;", "".join(flat)))


def cell_model(body):
    """Pin directions, output functions and the flop of one cell."""
    directions = {}
    functions = {}
    for pin, pin_body in groups(body, "pin"):
        if pin in ("VDD", "VSS"):
            continue
        attributes = own_attributes(pin_body)
        directions[pin] = attributes.get("direction")
        if directions[pin] == "output":
            functions[pin] = attributes["function"]
    if list(groups(body, "latch")) or list(groups(body, "statetable")):
        raise ValueError("latch or state table")
    flops = [(name, own_attributes(flop_body)) for name, flop_body in groups(body, "ff")]
    if len(flops) > 1:
        raise ValueError("more than one flop")
    return directions, functions, flops[0] if flops else None


def load_cells(paths):
    cells = {}
    for path in paths:
        for name, body in groups(read_text(path), "cell"):
            if name not in cells:
                try:
                    cells[name] = cell_model(body)
                except (KeyError, ValueError) as error:
                    cells[name] = "unsupported cell %s: %s" % (name, error)
    return cells


def expression(function, names):
    """A Liberty function in Verilog, with its pin and state names replaced."""
    if re.search(r"[^\w\s!*&+|^()]", function):
        raise ValueError("unsupported function " + function)
    text = function.replace("!", "~").replace("*", "&").replace("+", "|")

    def name(match):
        word = match.group(0)
        if word in ("0", "1"):
            return "1'b" + word
        if word not in names:
            raise ValueError("unknown name %s in %s" % (word, function))
        return names[word]

    return re.sub(r"\w+", name, text)


def expand(cell, instance, pins, cells, number):
    model = cells.get(cell)
    if model is None:
        raise ValueError("no Liberty cell " + cell)
    if isinstance(model, str):
        raise ValueError(model)
    directions, functions, flop = model
    names = {}
    for pin, direction in directions.items():
        connection = pins.get(pin, "").strip()
        if direction == "input":
            if not connection:
                raise ValueError("input %s of %s is open" % (pin, instance))
            names[pin] = "(%s)" % pins[pin]
    lines = []
    if flop:
        (state, inverted), attributes = [part.strip() for part in flop[0].split(",")], flop[1]
        register = "gate_state_%d" % number
        names[state] = register
        names[inverted] = "~" + register
        lines.append("  reg %s;" % register)
        events = ["posedge " + expression(attributes["clocked_on"], names)]
        branches = []
        for control, value in (("clear", "1'b0"), ("preset", "1'b1")):
            if control not in attributes:
                continue
            low = re.fullmatch(r"\s*!\s*(\w+)\s*", attributes[control])
            if not low:
                raise ValueError("%s of %s is not an active-low pin" % (control, cell))
            connection = pins[low.group(1)].strip()
            constant = CONSTANT.match(connection)
            if constant and constant.group(1) == "1":
                continue
            if constant:
                raise ValueError("%s of %s is held active" % (control, instance))
            events.append("negedge " + names[low.group(1)])
            branches.append((expression(attributes[control], names), value))
        if len(branches) == 2 and attributes.get("clear_preset_var1") != "L":
            raise ValueError("clear and preset of %s meet in an unsupported state" % cell)
        lines.append("  always @(%s)" % " or ".join(events))
        keyword = "if"
        for condition, value in branches:
            lines.append("    %s (%s) %s <= %s;" % (keyword, condition, register, value))
            keyword = "else if"
        next_state = expression(attributes["next_state"], names)
        lines.append("    %s%s <= %s;" % ("else " if branches else "", register, next_state))
    for pin, function in functions.items():
        connection = pins.get(pin, "").strip()
        if connection:
            lines.append("  assign %s = %s;" % (pins[pin], expression(function, names)))
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--output", required=True)
    parser.add_argument("liberty", nargs="+")
    arguments = parser.parse_args()
    cells = load_cells(arguments.liberty)

    start = re.compile(r"^\s+(\w+%s)\s+(\S+(?: )?)\s*\($" % CELL_SUFFIX)
    connection = re.compile(r"^\s+\.(\w+)\((.*)\),?$")
    count = 0
    with open(arguments.netlist) as netlist, open(arguments.output, "w") as output:
        instance = None
        for line in netlist:
            if instance is None:
                match = start.match(line)
                if match:
                    instance = (match.group(1), match.group(2), {})
                    continue
                if CELL_SUFFIX in line and not line.lstrip().startswith(("wire", "input", "output")):
                    sys.exit("cell in a form this script does not read: " + line.strip())
                output.write(line)
                continue
            if line.strip() == ");":
                try:
                    lines = expand(instance[0], instance[1], instance[2], cells, count)
                except (KeyError, ValueError) as error:
                    sys.exit("%s %s: %s" % (instance[0], instance[1], error))
                output.write("\n".join(lines) + "\n")
                count += 1
                instance = None
                continue
            match = connection.match(line)
            if not match:
                sys.exit("unread line in %s: %s" % (instance[1], line.strip()))
            instance[2][match.group(1)] = match.group(2)
        if instance is not None:
            sys.exit("netlist ends inside " + instance[1])
    print("%s: %d cells replaced by their functions" % (arguments.output, count))


if __name__ == "__main__":
    main()
