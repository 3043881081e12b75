#!/usr/bin/env python3
"""Write Verilog cell models from Liberty cell functions.

usage: gen_cell_models.py OUTPUT LIBERTY...
       gen_cell_models.py [--instances] --flatten NETLIST... -- OUTPUT LIBERTY...

Every cell becomes a module of continuous assigns, and every ff, latch or
statetable group an always block, so unknown values spread by the Verilog
operators alone.  With --flatten every cell instance of the netlists is
written inline into the module that holds it, from the same functions, and
the other instances and all nets are kept.  With --instances as well, each
output of a combinational cell becomes an instance of a UDP whose table holds
the same operators evaluated on 0, 1 and x, and a sequential cell an instance
of a module that holds its inline form.
"""

import argparse
import gzip
import itertools
import re
import sys

TOKEN = re.compile(r'\s+|\\\n|/\*.*?\*/|"(?:[^"\\]|\\.)*"|[A-Za-z0-9_.\-+!\[\]\']+|[(){}:;,]', re.S)


def tokens(text):
    position = 0
    for match in TOKEN.finditer(text):
        if match.start() != position:
            raise SystemExit(f"liberty: unexpected text at {position}: {text[position:position + 40]!r}")
        position = match.end()
        word = match.group()
        if word.isspace() or word.startswith('/*') or word == '\\\n':
            continue
        yield word
    if position != len(text):
        raise SystemExit(f"liberty: unexpected text at {position}")


class Group:
    def __init__(self, kind, args):
        self.kind = kind
        self.args = args
        self.attrs = {}
        self.groups = []

    def find(self, kind):
        return [group for group in self.groups if group.kind == kind]


def parse(text):
    stream = list(tokens(text))
    root = Group('root', [])
    stack = [root]
    index = 0
    while index < len(stream):
        word = stream[index]
        if word == '}':
            stack.pop()
            index += 1
            continue
        if word == ';':
            index += 1
            continue
        following = stream[index + 1]
        if following == ':':
            value = stream[index + 2]
            stack[-1].attrs[word] = value.strip('"')
            index += 3
        elif following == '(':
            close = stream.index(')', index)
            args = [arg.strip('"') for arg in stream[index + 2:close] if arg != ',']
            if close + 1 < len(stream) and stream[close + 1] == '{':
                group = Group(word, args)
                stack[-1].groups.append(group)
                stack.append(group)
                index = close + 2
            else:
                stack[-1].attrs.setdefault(word, args)
                index = close + 1
        else:
            raise SystemExit(f"liberty: cannot parse near {stream[index:index + 6]}")
    return root


# boolean functions

FUNCTION_TOKEN = re.compile(r"\s*([A-Za-z_][A-Za-z0-9_]*|[01]|[()!'*&+|^])")


def plain(function):
    """Liberty function to a Verilog expression of ~ & | ^, term by term."""
    items = []
    position = 0
    function = function.strip()
    while position < len(function):
        match = FUNCTION_TOKEN.match(function, position)
        if not match:
            raise SystemExit(f"function: cannot parse {function!r}")
        items.append(match.group(1))
        position = match.end()
    items.append(None)
    cursor = [0]

    def peek():
        return items[cursor[0]]

    def take():
        item = items[cursor[0]]
        cursor[0] += 1
        return item

    def primary():
        item = take()
        if item == '!':
            result = f"~{primary()}"
        elif item == '(':
            result = f"({disjunction()})"
            if take() != ')':
                raise SystemExit(f"function: unbalanced {function!r}")
        elif item in ('0', '1'):
            result = f"1'b{item}"
        elif item and re.match(r'[A-Za-z_]', item):
            result = item
        else:
            raise SystemExit(f"function: unexpected {item!r} in {function!r}")
        while peek() == "'":
            take()
            result = f"~{result}"
        return result

    def starts_operand(item):
        return item is not None and (item in ('!', '(', '0', '1') or re.match(r'[A-Za-z_]', item))

    def conjunction():
        terms = [xor()]
        while peek() in ('*', '&') or starts_operand(peek()):
            if peek() in ('*', '&'):
                take()
            terms.append(xor())
        return ' & '.join(terms)

    def xor():
        terms = [primary()]
        while peek() == '^':
            take()
            terms.append(primary())
        return ' ^ '.join(terms)

    def disjunction():
        terms = [conjunction()]
        while peek() in ('+', '|'):
            take()
            terms.append(conjunction())
        return ' | '.join(terms)

    result = disjunction()
    if peek() is not None:
        raise SystemExit(f"function: trailing text in {function!r}")
    return result


def truth(text, names):
    """The truth table of a Verilog expression of ~ & | ^ as a tuple."""
    code = text.replace("1'b0", '0').replace("1'b1", '1')
    rows = []
    for row in range(1 << len(names)):
        values = {name: (row >> index) & 1 for index, name in enumerate(names)}
        rows.append(eval(code, {}, values) & 1)
    return tuple(rows)


CUBE = re.compile(r'^\((!?\w+(?: \* !?\w+)*)\)$')


def join(operator, terms):
    terms = [term if re.fullmatch(r'\w+', term) else f"({term})" for term in terms]
    return f' {operator} '.join(terms)


def factor(cubes):
    """Algebraic factoring of a sum of products of positive literals, fully bracketed."""
    cubes = sorted((set(cube) for cube in cubes), key=sorted)
    common = set.intersection(*map(set, cubes))
    if common:
        rest = [cube - common for cube in cubes]
        terms = sorted(common)
        if all(rest):
            terms.append(factor(rest))
        return join('&', terms)
    if len(cubes) == 1:
        return join('&', sorted(cubes[0]))
    counts = {}
    for cube in cubes:
        for literal in cube:
            counts[literal] = counts.get(literal, 0) + 1
    literal = max(sorted(counts), key=lambda name: counts[name])
    if counts[literal] < 2:
        return join('|', [join('&', sorted(cube)) for cube in cubes])
    # literals with the same quotient share it, as in a product of sums
    def quotient(name):
        return frozenset(frozenset(cube - {name}) for cube in cubes if name in cube)

    shared = quotient(literal)
    group = [name for name in sorted(counts) if quotient(name) == shared]
    inside = [set(cube) for cube in shared]
    outside = [cube for cube in cubes if not group_covers(cube, group, shared)]
    head = join('|', group)
    term = join('&', [head, factor(inside)]) if all(inside) else head
    return term if not outside else join('|', [term, factor(outside)])


def group_covers(cube, group, shared):
    return any(name in cube and frozenset(cube - {name}) in shared for name in group)


def dual(text):
    return text.replace('&', '#').replace('|', '&').replace('#', '|')


def expression(function):
    """Liberty function to a Verilog expression, factored to keep the simulator's gates few."""
    text = plain(function)
    names = sorted(set(re.findall(r"(?<!')\b[A-Za-z_]\w*", text)))
    if not names or len(names) > 10:
        return text
    table = truth(text, names)
    parity = tuple(bin(row).count('1') & 1 for row in range(1 << len(names)))
    if len(names) > 1 and table == parity:
        return ' ^ '.join(names)
    if len(names) > 1 and table == tuple(1 - bit for bit in parity):
        return f"~({' ^ '.join(names)})"
    cubes = [CUBE.match(term.strip()) for term in function.split('+')]
    if len(cubes) < 2 and len(names) < 2 or not all(cubes):
        return text
    literals = [match.group(1).split(' * ') for match in cubes]
    signs = {literal.startswith('!') for cube in literals for literal in cube}
    if len(signs) != 1:
        return text
    positive = [{literal.lstrip('!') for literal in cube} for cube in literals]
    factored = factor(positive)
    # a sum of inverted literals is the inverse of the dual product of sums
    result = f"~({dual(factored)})" if signs == {True} else factored
    if truth(result, names) != table:
        raise SystemExit(f"function: factoring {function!r} gave {result!r}")
    return result


def level(value):
    return {'L': "1'b0", 'H': "1'b1", 'X': "1'bx", 'N': None, 'T': None}[value]


# cells

class Cell:
    def __init__(self, group):
        self.name = group.args[0]
        self.inputs = []
        self.outputs = []
        self.assigns = []
        self.state = []
        self.blocks = []
        self.sequential = []
        for pin in group.find('pin'):
            name = pin.args[0]
            direction = pin.attrs.get('direction')
            if direction == 'input':
                self.inputs.append(name)
            elif direction == 'output':
                self.outputs.append(name)
                function = pin.attrs.get('function', pin.attrs.get('state_function'))
                if function is None:
                    raise SystemExit(f"{self.name}: output {name} has no function")
                self.assigns.append((name, expression(function)))
        for ff in group.find('ff'):
            self.flop(ff)
        for latch in group.find('latch'):
            self.latch(latch)
        for table in group.find('statetable'):
            self.statetable(table)
        for other in ('ff_bank', 'latch_bank', 'bus', 'bundle'):
            if group.find(other):
                raise SystemExit(f"{self.name}: {other} groups are not modelled")

    def flop(self, ff):
        state, inverse = ff.args
        self.state += [state, inverse]
        attrs = ff.attrs
        clock = expression(attrs['clocked_on'])
        data = expression(attrs['next_state'])
        clear = expression(attrs['clear']) if 'clear' in attrs else None
        preset = expression(attrs['preset']) if 'preset' in attrs else None
        events = ['posedge clocked']
        lines = [f"  wire clocked = {clock};"]
        if clear:
            lines.append(f"  wire cleared = {clear};")
            events.append('posedge cleared')
        if preset:
            lines.append(f"  wire preset = {preset};")
            events.append('posedge preset')
        # clear and preset together give the clear_preset values
        both = [level(attrs.get('clear_preset_var1', 'X')), level(attrs.get('clear_preset_var2', 'X'))]
        if clear and preset:
            values = [f"cleared ? (preset ? {both[0]} : 1'b0) : preset ? 1'b1 : {data}",
                      f"cleared ? (preset ? {both[1]} : 1'b1) : preset ? 1'b0 : ~({data})"]
        elif clear:
            values = [f"cleared ? 1'b0 : {data}", f"cleared ? 1'b1 : ~({data})"]
        elif preset:
            values = [f"preset ? 1'b1 : {data}", f"preset ? 1'b0 : ~({data})"]
        else:
            values = [data, f"~({data})"]
        # releasing one of clear and preset while the other stays asserted is no edge of
        # the asserted one, so a second block applies the one that remains
        released = None
        if clear and preset:
            released = [f"cleared ? (preset ? {both[0]} : 1'b0) : preset ? 1'b1 : {state}",
                        f"cleared ? (preset ? {both[1]} : 1'b1) : preset ? 1'b0 : {inverse}"]
        self.sequential.append(('ff', (state, inverse), attrs['clocked_on'], attrs.get('clear'),
                                attrs.get('preset'), values, released))
        lines.append(f"  always @({' or '.join(events)}) begin")
        for variable, value in zip((state, inverse), values):
            lines.append(f"    {variable} <= {value};")
        lines.append("  end")
        if released:
            lines.append("  always @(negedge cleared or negedge preset) begin")
            for variable, value in zip((state, inverse), released):
                lines.append(f"    {variable} <= {value};")
            lines.append("  end")
        self.blocks.append('\n'.join(lines))

    def latch(self, latch):
        state, inverse = latch.args
        self.state += [state, inverse]
        attrs = latch.attrs
        if 'clear' in attrs or 'preset' in attrs:
            raise SystemExit(f"{self.name}: latch clear and preset are not modelled")
        enable = expression(attrs['enable'])
        data = expression(attrs['data_in'])
        self.sequential.append(('latch', (state, inverse), enable, data))
        self.blocks.append('\n'.join([
            f"  wire open = {enable};",
            f"  wire data = {data};",
            "  always @(open or data) begin",
            f"    {state} = open ? data : {state};",
            f"    {inverse} = ~{state};",
            "  end",
        ]))

    def statetable(self, table):
        # rows of inputs, current state and next state, with N for hold, read as a
        # latch that is open where no row holds and loads the sum of the H rows
        inputs = table.args[0].split()
        states = table.args[1].split()
        if len(states) != 1:
            raise SystemExit(f"{self.name}: statetable with {len(states)} states")
        state = states[0]
        self.state.append(state)
        rows = [row.strip() for row in table.attrs['table'].replace('\\', ' ').split(',') if row.strip()]
        hold_terms = []
        high_terms = []
        for row in rows:
            fields = [field.split() for field in row.split(':')]
            if len(fields) != 3 or fields[1] != ['-'] or len(fields[0]) != len(inputs):
                raise SystemExit(f"{self.name}: statetable row {row!r} not modelled")
            term = []
            for pin, value in zip(inputs, fields[0]):
                if value == 'H':
                    term.append(pin)
                elif value == 'L':
                    term.append(f"~{pin}")
                elif value != '-':
                    raise SystemExit(f"{self.name}: statetable value {value!r} not modelled")
            term = ' & '.join(term) or "1'b1"
            if fields[2] == ['N']:
                hold_terms.append(f"({term})")
            elif fields[2] == ['H']:
                high_terms.append(f"({term})")
            elif fields[2] != ['L']:
                raise SystemExit(f"{self.name}: statetable next state {fields[2]} not modelled")
        hold = ' | '.join(hold_terms) or "1'b0"
        high = ' | '.join(high_terms) or "1'b0"
        self.sequential.append(('latch', (state,), f"~({hold})", high))
        self.blocks.append('\n'.join([
            f"  wire open = ~({hold});",
            f"  wire data = {high};",
            "  always @(open or data) begin",
            f"    {state} = open ? data : {state};",
            "  end",
        ]))

    def module(self):
        lines = module_header(self)
        if self.state:
            lines.append(f"  reg {', '.join(self.state)};")
        lines += self.blocks
        for name, value in self.assigns:
            lines.append(f"  assign {name} = {value};")
        lines.append("endmodule")
        return '\n'.join(lines)


IDENTIFIER = re.compile(r"(?<!')\b([A-Za-z_][A-Za-z0-9_]*)\b")


class Level:
    """A 0, 1 or unknown (None) value under the Verilog bitwise operators."""

    def __init__(self, value):
        self.value = value

    def __invert__(self):
        return Level(None if self.value is None else 1 - self.value)

    def __and__(self, other):
        if 0 in (self.value, other.value):
            return Level(0)
        return Level(1 if self.value == other.value == 1 else None)

    def __or__(self, other):
        if 1 in (self.value, other.value):
            return Level(1)
        return Level(0 if self.value == other.value == 0 else None)

    def __xor__(self, other):
        if None in (self.value, other.value):
            return Level(None)
        return Level(self.value ^ other.value)


def primitive(name, output, inputs, value):
    """A combinational UDP whose table is the expression evaluated on 0, 1 and x."""
    code = value.replace("1'b0", 'Level(0)').replace("1'b1", 'Level(1)')
    lines = [f"primitive {name} ({output}, {', '.join(inputs)});", f"  output {output};",
             f"  input {', '.join(inputs)};", "  table"]
    for row in itertools.product('01x', repeat=len(inputs)):
        values = {pin: Level(None if level == 'x' else int(level)) for pin, level in zip(inputs, row)}
        result = eval(code, {'Level': Level}, values).value
        lines.append(f"    {' '.join(row)} : {'x' if result is None else result};")
    lines += ["  endtable", "endprimitive"]
    return '\n'.join(lines)


def inline(cell, number, connections, primitives=None):
    """The cell's functions written into its parent, on the instance's nets.

    With primitives given, an output that is a function of the inputs alone becomes an
    instance of a UDP, which Icarus holds as one table where an expression takes a gate
    and a net for every operator, and the UDP is added to primitives."""
    unknown = "1'bx"
    names = {pin: f"({connections.get(pin) or unknown})" for pin in cell.inputs}
    for state in cell.state:
        names[state] = f"\\${state}{number} "

    def substitute(text, extra=None):
        table = dict(names, **(extra or {}))
        return IDENTIFIER.sub(lambda match: table.get(match.group(1), match.group(1)), text)

    def event(function):
        text = expression(function)
        if text in cell.inputs:
            return f"posedge {names[text]}"
        if text.startswith('~') and text[1:] in cell.inputs:
            return f"negedge {names[text[1:]]}"
        return f"posedge ({substitute(text)})"

    def opposite(text):
        edge, rest = text.split(' ', 1)
        return ('negedge ' if edge == 'posedge' else 'posedge ') + rest

    used = set()
    for name, value in cell.assigns:
        used.update(IDENTIFIER.findall(value))
    lines = []
    for item in cell.sequential:
        if item[0] == 'ff':
            _, states, clock, clear, preset, values, released = item
            events = [event(clock)]
            extra = {}
            if clear:
                events.append(event(clear))
                extra['cleared'] = f"({substitute(expression(clear))})"
            if preset:
                events.append(event(preset))
                extra['preset'] = f"({substitute(expression(preset))})"
            releases = [opposite(item) for item in events[1:]]
            for index, state in enumerate(states):
                if state in used:
                    lines.append(f"  reg {names[state]};")
                    lines.append(f"  always @({' or '.join(events)}) {names[state]} <= {substitute(values[index], extra)};")
                    if released:
                        lines.append(f"  always @({' or '.join(releases)}) {names[state]} <= "
                                     f"{substitute(released[index], extra)};")
        else:
            _, states, enable, data = item
            state = states[0]
            lines.append(f"  reg {names[state]};")
            lines.append(f"  always @* {names[state]} = {substitute(enable)} ? {substitute(data)} : {names[state]};")
            if len(states) > 1 and states[1] in used:
                lines.append(f"  wire {names[states[1]]} = ~{names[state]};")
    for name, value in cell.assigns:
        if not connections.get(name):
            continue
        pins = [pin for pin in cell.inputs if pin in IDENTIFIER.findall(value)]
        if primitives is not None and pins and set(IDENTIFIER.findall(value)) <= set(cell.inputs):
            udp = f"{cell.name}__{name}"
            primitives.setdefault(udp, (name, pins, value))
            terminals = [connections[name]] + [connections.get(pin) or unknown for pin in pins]
            lines.append(f"  {udp} ({', '.join(terminals)});")
        else:
            lines.append(f"  assign {connections[name]} = {substitute(value)};")
    return lines


HEADER = re.compile(r'^\s+(\S+)\s+(\\\S+\s|[A-Za-z_][\w$]*)\s*\($')
ATTRIBUTE = re.compile(r'^\s*\(\*.*\*\)\s*$')
PIN = re.compile(r'^\s*\.(\w+)\((.*)\),?\s*$')


def flatten(netlists, cells, output, instances=False):
    count = 0
    kept = set()
    primitives = {} if instances else None
    for path in netlists:
        with open(path) as netlist:
            lines = iter(netlist)
            for line in lines:
                # attributes take memory in the simulator and mean nothing there
                if ATTRIBUTE.match(line):
                    continue
                match = HEADER.match(line)
                if not match or match.group(1) not in cells:
                    output.write(line)
                    continue
                cell = cells[match.group(1)]
                instance = [line]
                connections = {}
                for pin_line in lines:
                    instance.append(pin_line)
                    if pin_line.strip() == ');':
                        break
                    pin = PIN.match(pin_line)
                    if not pin:
                        raise SystemExit(f"{path}: cannot read connection {pin_line.strip()!r}")
                    connections[pin.group(1)] = pin.group(2).strip() and pin.group(2)
                # Icarus finds each signal that an always block reads by a linear search of
                # the block's scope, so a flop written into a large flat module costs time in
                # proportion to the module, and a sequential cell keeps a module of its own
                if instances and cell.sequential:
                    output.write(''.join(instance))
                    kept.add(cell.name)
                else:
                    output.write('\n'.join(inline(cell, count, connections, primitives)) + '\n')
                count += 1
    for name in sorted(kept):
        output.write('\n' + wrapped(cells[name]) + '\n')
    for name, (pin, pins, value) in sorted((primitives or {}).items()):
        output.write('\n' + primitive(name, pin, pins, value) + '\n')
    return count


def module_header(cell):
    """The module line and port declarations of a cell."""
    lines = [f"module {cell.name} ({', '.join(cell.outputs + cell.inputs)});"]
    if cell.outputs:
        lines.append(f"  output {', '.join(cell.outputs)};")
    if cell.inputs:
        lines.append(f"  input {', '.join(cell.inputs)};")
    return lines


def wrapped(cell):
    """A module holding the inline form of the cell on its own ports."""
    lines = module_header(cell)
    lines += inline(cell, 0, {pin: pin for pin in cell.outputs + cell.inputs})
    lines.append("endmodule")
    return '\n'.join(lines)


def read_cells(paths):
    cells = {}
    for path in paths:
        opener = gzip.open if path.endswith('.gz') else open
        with opener(path, 'rt') as handle:
            root = parse(handle.read())
        for library in root.find('library'):
            for group in library.find('cell'):
                cell = Cell(group)
                cells.setdefault(cell.name, cell)
    return cells


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--flatten', nargs='+', metavar='NETLIST', default=[])
    parser.add_argument('--instances', action='store_true')
    parser.add_argument('output')
    parser.add_argument('liberty', nargs='+')
    options = parser.parse_args()
    cells = read_cells(options.liberty)
    with open(options.output, 'w') as handle:
        handle.write("// generated by scripts/gen_cell_models.py from the Liberty functions, do not edit\n")
        if options.flatten:
            count = flatten(options.flatten, cells, handle, options.instances)
            print(f"{count} cell instances written", file=sys.stderr)
            return
        handle.write("`timescale 1ns / 1ps\n\n")
        for name in sorted(cells):
            handle.write(cells[name].module() + '\n\n')
    print(f"{len(cells)} cells", file=sys.stderr)


if __name__ == '__main__':
    main()
