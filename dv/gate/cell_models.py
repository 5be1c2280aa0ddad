#!/usr/bin/env python3
"""Write functional cell models from Liberty views and rewrite a netlist onto them."""

import argparse
import gzip
import itertools
import re
import shutil
import sys

GROUP = re.compile(r'^\s*(\w+)\s*\(([^)]*)\)\s*\{')
ATTRIBUTE = re.compile(r'^\s*(\w+)\s*:\s*"?([^";]*)"?\s*;')
TOKEN = re.compile(r'\s*(!|\*|&|\+|\||\^|\(|\)|\'|[A-Za-z_][A-Za-z0-9_]*|[01])')
TABLE = re.compile(r'^\s*table\s*:\s*"')
TABLE_LEVELS = {'L': 0, 'H': 1}
INSTANCE = re.compile(r'^(\s*)(\S+)\s+(\\\S+ |\S+)\s*\($')
CONNECTION = re.compile(r'^\s*\.(\w+)\((.*)\),?$')
ATTRIBUTES = re.compile(r'^\s*\(\*.*\*\)\s*$')

# flop outputs change this long after the clock edge, so that a clock reaching two flops through
# a different number of zero-delay cells cannot race the data between them
FLOP_DELAY = '#0.001'
EDGES = [('0', '1'), ('1', '0'), ('0', 'x'), ('x', '0'), ('1', 'x'), ('x', '1')]


def open_liberty(path):
    if path.endswith('.gz'):
        return gzip.open(path, 'rt')
    return open(path)


def read_cells(path):
    cells = {}
    stack = []
    cell = None
    table = None
    with open_liberty(path) as text:
        for line in text:
            # a state table spans several lines, each ending in a backslash
            if table is None and stack and stack[-1][0] == 'statetable' and TABLE.match(line):
                table = ''
            if table is not None:
                table += line.replace('\\', ' ')
                if '";' not in line:
                    continue
                stack[-1][1]['table'] = table.split('"')[1]
                table = None
                for _ in range(max(line.count('}') - line.count('{'), 0)):
                    if stack:
                        stack.pop()
                continue

            group = GROUP.match(line)
            if group:
                kind = group.group(1)
                names = [name.strip().strip('"') for name in group.group(2).split(',')]
                entry = (kind, None)
                if kind == 'cell':
                    cell = {'name': names[0], 'pins': {}, 'order': [], 'state': None}
                    cells[cell['name']] = cell
                    entry = ('cell', cell)
                elif cell is not None and kind == 'pin' and stack and stack[-1][0] == 'cell':
                    pin = {'direction': None, 'function': None, 'state_function': None}
                    cell['pins'][names[0]] = pin
                    cell['order'].append(names[0])
                    entry = ('pin', pin)
                elif cell is not None and kind in ('ff', 'latch', 'statetable'):
                    state = {'kind': kind, 'names': names}
                    cell['state'] = state
                    entry = (kind, state)
                stack.append(entry)
                if line.count('}') > line.count('{') - 1:
                    stack.pop()
                continue

            attribute = ATTRIBUTE.match(line)
            if attribute and stack:
                kind, target = stack[-1]
                name, value = attribute.group(1), attribute.group(2).strip()
                if kind == 'pin' and name in ('direction', 'function', 'state_function'):
                    target[name] = value
                elif kind in ('ff', 'latch'):
                    target[name] = value

            for _ in range(max(line.count('}') - line.count('{'), 0)):
                if stack:
                    kind, _target = stack.pop()
                    if kind == 'cell':
                        cell = None
    return cells


class Function:
    """Liberty boolean function, as a Verilog expression and as a Python evaluator."""

    def __init__(self, text):
        self.text = text
        self.tokens = []
        position = 0
        text = text.strip()
        while position < len(text):
            token = TOKEN.match(text, position)
            if not token:
                raise ValueError(f'cannot read function "{text}"')
            self.tokens.append(token.group(1))
            position = token.end()
        self.position = 0
        self.tree = self.parse_or()
        if self.position != len(self.tokens):
            raise ValueError(f'cannot read function "{text}"')

    def peek(self):
        return self.tokens[self.position] if self.position < len(self.tokens) else None

    def take(self):
        self.position += 1
        return self.tokens[self.position - 1]

    def parse_or(self):
        node = self.parse_xor()
        while self.peek() in ('+', '|'):
            self.take()
            node = ('|', node, self.parse_xor())
        return node

    def parse_xor(self):
        node = self.parse_and()
        while self.peek() == '^':
            self.take()
            node = ('^', node, self.parse_and())
        return node

    def parse_and(self):
        node = self.parse_unary()
        while self.peek() not in (None, '+', '|', '^', ')'):
            if self.peek() in ('*', '&'):
                self.take()
            node = ('&', node, self.parse_unary())
        return node

    def parse_unary(self):
        if self.peek() == '!':
            self.take()
            return ('~', self.parse_unary())
        token = self.take()
        if token == '(':
            node = self.parse_or()
            if self.take() != ')':
                raise ValueError(f'unbalanced function "{self.text}"')
        elif token in ('0', '1'):
            node = ('const', int(token))
        else:
            node = ('name', token)
        while self.peek() == "'":
            self.take()
            node = ('~', node)
        return node

    def names(self, node=None):
        node = self.tree if node is None else node
        if node[0] == 'name':
            return {node[1]}
        if node[0] == 'const':
            return set()
        return set().union(*(self.names(child) for child in node[1:]))

    def verilog(self, names=None, node=None):
        node = self.tree if node is None else node
        if node[0] == 'name':
            return f'({names[node[1]]})' if names else node[1]
        if node[0] == 'const':
            return f"1'b{node[1]}"
        if node[0] == '~':
            return '~' + self.verilog(names, node[1])
        return f'({self.verilog(names, node[1])} {node[0]} {self.verilog(names, node[2])})'

    def edge(self, names):
        """Event of a pin or its inverse, such as posedge of a clock."""
        if self.tree[0] == 'name':
            return f'posedge {names[self.tree[1]]}'
        if self.tree[0] == '~' and self.tree[1][0] == 'name':
            return f'negedge {names[self.tree[1][1]]}'
        raise ValueError(f'no edge for function "{self.text}"')

    def value(self, values, node=None):
        node = self.tree if node is None else node
        if node[0] == 'name':
            return values[node[1]]
        if node[0] == 'const':
            return node[1]
        if node[0] == '~':
            return 1 - self.value(values, node[1])
        left = self.value(values, node[1])
        right = self.value(values, node[2])
        return {'&': left & right, '|': left | right, '^': left ^ right}[node[0]]


def merged(results):
    results = set(results)
    return str(results.pop()) if len(results) == 1 else 'x'


def completions(levels):
    """Every assignment of 0 and 1 to the unknown entries of levels."""
    choices = [(0, 1) if level == 'x' else (int(level),) for level in levels]
    return itertools.product(*choices)


class Cell:

    def __init__(self, liberty):
        self.name = liberty['name']
        pins = liberty['pins']
        self.inputs = [name for name in liberty['order'] if pins[name]['direction'] == 'input']
        self.outputs = [name for name in liberty['order'] if pins[name]['direction'] == 'output']
        self.functions = {}
        for name in self.outputs:
            function = pins[name]['function'] or pins[name]['state_function']
            if function is None:
                raise ValueError(f'output {name} of {self.name} has no function')
            self.functions[name] = Function(function)
        self.state = liberty['state']
        self.rows = None
        if self.state and self.state['kind'] == 'statetable':
            self.table_setup()
        elif self.state:
            self.state_setup()

    def state_setup(self):
        state = self.state
        self.kind = state['kind']
        self.var, self.var_inverse = state['names'][0], state['names'][1]
        parts = {'clear': None, 'preset': None, 'clocked_on': None, 'next_state': None,
                 'enable': None, 'data_in': None}
        for key in parts:
            if key in state:
                parts[key] = Function(state[key])
        self.parts = parts
        self.both = state.get('clear_preset_var1', 'X')
        if self.kind == 'latch' and (parts['clear'] or parts['preset']):
            raise ValueError(f'latch {self.name} with clear or preset is not modelled')
        if len(self.outputs) != 1:
            raise ValueError(f'{self.name}: one output expected')
        text = self.functions[self.outputs[0]].text.strip()
        if text not in (self.var, self.var_inverse):
            raise ValueError(f'{self.name}: output is not the state')
        self.inverted = text == self.var_inverse

    # A state table is taken as level-sensitive with one internal node, as the clock gates have.
    # The primitive form follows the table row by row, and the two-state forms see it as a latch
    # whose enable and data are read from the table.
    def table_setup(self):
        state = self.state
        self.table_inputs = state['names'][0].split()
        nodes = state['names'][1].split()
        if len(nodes) != 1 or set(self.table_inputs) - set(self.inputs):
            raise ValueError(f'{self.name}: state table of other than input pins and one node')
        self.kind = 'latch'
        self.var, self.var_inverse = nodes[0], None
        self.rows = []
        for row in state.get('table', '').split(','):
            fields = [field.split() for field in row.split(':')]
            if len(fields) != 3 or len(fields[0]) != len(self.table_inputs) or \
                    len(fields[1]) != 1 or len(fields[2]) != 1 or \
                    set(fields[0] + fields[1]) - {'L', 'H', '-'} or fields[2][0] not in 'LHNX':
                raise ValueError(f'{self.name}: cannot read state table row "{row.strip()}"')
            self.rows.append((fields[0], fields[1][0], fields[2][0]))
        self.both = 'X'
        self.inverted = False

        enable = []
        data = []
        for bits in itertools.product((0, 1), repeat=len(self.inputs)):
            values = dict(zip(self.inputs, bits))
            low, high = self.table_next(values, 0), self.table_next(values, 1)
            if low is None or high is None or (low, high) == (1, 0):
                raise ValueError(f'{self.name}: state table is not a latch')
            enable.append(int(low == high))
            data.append(low if low == high else 0)
        self.parts = {'clear': None, 'preset': None, 'clocked_on': None, 'next_state': None,
                      'enable': Function(sum_of_products(enable, self.inputs)),
                      'data_in': Function(sum_of_products(data, self.inputs))}

    def table_next(self, values, state):
        """Next value of the node from the first matching row, None where the table gives X."""
        for levels, current, following in self.rows:
            if all(level == '-' or TABLE_LEVELS[level] == values[name]
                   for name, level in zip(self.table_inputs, levels)) and \
                    (current == '-' or TABLE_LEVELS[current] == state):
                return {'L': 0, 'H': 1, 'N': state, 'X': None}[following]
        return None

    def step(self, old, new, state):
        """Next state of a flop or latch from known values."""
        if self.rows is not None:
            return self.table_next(new, state)
        parts = self.parts
        clear = parts['clear'].value(new) if parts['clear'] else 0
        preset = parts['preset'].value(new) if parts['preset'] else 0
        if clear and preset:
            return {'L': 0, 'H': 1, 'N': state, 'T': 1 - state}.get(self.both, None)
        if clear:
            return 0
        if preset:
            return 1
        if self.kind == 'latch':
            return parts['data_in'].value(new) if parts['enable'].value(new) else state
        if parts['clocked_on'].value(old) == 0 and parts['clocked_on'].value(new) == 1:
            return parts['next_state'].value(new)
        return state

    # module form, two-state in its flops

    def module(self, suffix):
        ports = [f'    input  {name}' for name in self.inputs]
        ports += [f'    output {name}' for name in self.outputs]
        lines = [f'module {self.name}{suffix} (', ',\n'.join(ports), ');']
        if self.state:
            self.module_state(lines)
        for name in self.outputs:
            lines.append(f'  assign {name} = {self.functions[name].verilog()};')
        lines.append('endmodule')
        return '\n'.join(lines) + '\n'

    def module_state(self, lines):
        parts = self.parts
        var = self.var
        lines.append(f'  reg {var};')
        if self.var_inverse:
            lines.append(f'  wire {self.var_inverse} = ~{var};')
        if self.kind == 'latch':
            lines.append(f"  wire enable = {parts['enable'].verilog()};")
            lines.append(f"  wire data = {parts['data_in'].verilog()};")
            lines.append(f'  always @(enable or data) if (enable) {var} = data;')
            return

        lines.append(f"  wire clock = {parts['clocked_on'].verilog()};")
        lines.append(f"  wire next = {parts['next_state'].verilog()};")
        forcing = [name for name in ('clear', 'preset') if parts[name]]
        for name in forcing:
            lines.append(f'  wire {name} = {parts[name].verilog()};')
        events = ' or '.join(['posedge clock'] + [f'posedge {name}' for name in forcing])
        lines.append(f'  always @({events}) begin')
        self.module_forcing(lines, forcing)
        lines.append(f"    {'else ' if forcing else ''}{var} <= next;")
        lines.append('  end')
        if len(forcing) == 2:
            # a release is an event of its own, because the other input may still hold the state
            lines.append('  always @(negedge clear or negedge preset) begin')
            self.module_forcing(lines, forcing)
            lines.append('  end')

    def module_forcing(self, lines, forcing):
        var = self.var
        both = {'L': "1'b0", 'H': "1'b1", 'N': var, 'T': '~' + var}.get(self.both, "1'bx")
        if len(forcing) == 2:
            lines.append(f'    if (clear && preset) {var} <= {both};')
            lines.append(f"    else if (clear) {var} <= 1'b0;")
            lines.append(f"    else if (preset) {var} <= 1'b1;")
        elif forcing:
            value = "1'b0" if forcing[0] == 'clear' else "1'b1"
            lines.append(f'    if ({forcing[0]}) {var} <= {value};')

    # inline form, two-state, for Verilator

    def statements(self, name, connections, indent, tied):
        """Continuous assignments and always blocks that stand for one instance."""
        names = dict(connections)
        for pin in self.inputs:
            if not names.get(pin):
                raise ValueError(f'input {pin} of {name} is not connected')
        lines = []
        if self.state and self.kind == 'latch':
            state = label(name, '__state')
            names[self.var] = state
            if self.var_inverse:
                names[self.var_inverse] = '~' + state
            lines.append(f'reg {state};')
            lines.append(f"always @* if ({self.parts['enable'].verilog(names)}) {state} = "
                         f"{self.parts['data_in'].verilog(names)};")
        elif self.state:
            state = label(name, '__state')
            names[self.var] = state
            names[self.var_inverse] = '~' + state
            parts = self.parts
            # A clear or preset that a tie cell holds inactive is left out, because Verilator
            # would otherwise see the state driven from two always blocks.
            forcing = [part for part in ('clear', 'preset')
                       if parts[part] and not self.held_off(parts[part], connections, tied)]
            events = [parts['clocked_on'].edge(names)] + [parts[part].edge(names) for part in forcing]
            lines.append(f'reg {state};')
            lines.append(f"always @({' or '.join(events)})")
            both = {'L': "1'b0", 'H': "1'b1", 'N': state, 'T': '~' + state}.get(self.both, "1'bx")
            conditions = {part: parts[part].verilog(names) for part in forcing}
            if len(forcing) == 2:
                lines.append(f"  if ({conditions['clear']} && {conditions['preset']}) {state} <= {both};")
                lines.append(f"  else if ({conditions['clear']}) {state} <= 1'b0;")
                lines.append(f"  else if ({conditions['preset']}) {state} <= 1'b1;")
            elif forcing:
                value = "1'b0" if forcing[0] == 'clear' else "1'b1"
                lines.append(f'  if ({conditions[forcing[0]]}) {state} <= {value};')
            lines.append(f"  {'else ' if forcing else ''}{state} <= "
                         f"{parts['next_state'].verilog(names)};")
            if len(forcing) == 2:
                release = [parts[part].edge(names).replace('posedge', 'fall').replace(
                    'negedge', 'posedge').replace('fall', 'negedge') for part in forcing]
                lines.append(f"always @({' or '.join(release)})")
                lines.append(f"  if ({conditions['clear']} && {conditions['preset']}) {state} <= {both};")
                lines.append(f"  else if ({conditions['clear']}) {state} <= 1'b0;")
                lines.append(f"  else if ({conditions['preset']}) {state} <= 1'b1;")
        for pin in self.outputs:
            if connections.get(pin):
                lines.append(f'assign {connections[pin]} = {self.functions[pin].verilog(names)};')
        return [indent + line + '\n' for line in lines]

    @staticmethod
    def held_off(function, connections, tied):
        values = {}
        for pin in function.names():
            net = connections[pin].strip()
            constant = re.fullmatch(r"1'[bh]([01])", net)
            if constant:
                values[pin] = int(constant.group(1))
            elif net in tied:
                values[pin] = tied[net]
            else:
                return False
        return function.value(values) == 0

    # primitive form

    def primitive_names(self):
        return {name: f'{self.name}__{name}' for name in self.outputs}

    def state_primitive_name(self):
        return f'{self.name}__{self.var}'

    def primitives(self):
        if self.rows is not None:
            return [self.sequential_primitive(self.var, self.state_primitive_name())] + \
                [self.combinational_primitive(name, self.inputs + [self.var])
                 for name in self.outputs]
        if self.state:
            return [self.sequential_primitive()]
        return [self.combinational_primitive(name) for name in self.outputs]

    # Each table row is a prime implicant of the output or of its inverse, with ? for the inputs
    # it leaves out, so an output is known exactly when every 0 and 1 in place of the unknown
    # inputs gives the same value.
    def combinational_primitive(self, output, inputs=None):
        function = self.functions[output]
        inputs = inputs or self.inputs
        name = self.primitive_names()[output]
        if not inputs:
            return None
        table = [function.value(dict(zip(inputs, bits)))
                 for bits in itertools.product((0, 1), repeat=len(inputs))]
        rows = []
        for value in (0, 1):
            for cube in prime_cubes(table, len(inputs), value):
                rows.append(f"    {' '.join(cube)} : {value};")
        lines = [f"primitive {name} ({output}, {', '.join(inputs)});",
                 f'  output {output};', f"  input {', '.join(inputs)};", '  table']
        lines += rows
        lines += ['  endtable', 'endprimitive']
        return '\n'.join(lines) + '\n'

    # one row for every single-input change from every input and state level, its result merged
    # over the 0 and 1 that each unknown could stand for
    def sequential_primitive(self, output=None, name=None):
        output = output or self.outputs[0]
        name = name or self.primitive_names()[output]
        inputs = self.inputs
        lines = [f"primitive {name} ({output}, {', '.join(inputs)});",
                 f'  output {output};', f'  reg {output};', f"  input {', '.join(inputs)};",
                 '  table']
        for index in range(len(inputs)):
            others = itertools.product('01x', repeat=len(inputs) - 1)
            for levels in others:
                for edge in EDGES:
                    for state in '01x':
                        old = list(levels[:index]) + [edge[0]] + list(levels[index:])
                        new = list(levels[:index]) + [edge[1]] + list(levels[index:])
                        result = self.resolve(old, new, state, index)
                        columns = list(levels[:index]) + [f'({edge[0]}{edge[1]})'] + \
                            list(levels[index:])
                        lines.append(f"    {' '.join(columns)} : {state} : {result};")
        lines += ['  endtable', 'endprimitive']
        return '\n'.join(lines) + '\n'

    def resolve(self, old, new, state, index):
        """Output after one input moves from old to new, over every 0 and 1 for its unknowns."""
        results = []
        unknown_state = self.flip(state)
        for before in completions(old):
            for after_edge in completions(new[index]):
                after = list(before)
                after[index] = after_edge[0]
                for current in completions(unknown_state):
                    next_state = self.step(dict(zip(self.inputs, before)),
                                           dict(zip(self.inputs, after)), current[0])
                    if next_state is None:
                        return 'x'
                    results.append(next_state)
        return self.flip(merged(results))

    def flip(self, level):
        """Between the output pin and the state, which may be its inverse."""
        if not self.inverted or level == 'x':
            return level
        return str(1 - int(level))


def label(name, suffix):
    """A name derived from an instance name, which may be an escaped identifier."""
    return name[:-1] + suffix + ' ' if name.startswith('\\') else name + suffix


def sum_of_products(table, inputs):
    """Liberty function of the inputs that is 1 where the table is."""
    cubes = prime_cubes(table, len(inputs), 1)
    if not cubes:
        return '0'
    terms = []
    for cube in cubes:
        factors = [name if level == '1' else '!' + name
                   for name, level in zip(inputs, cube) if level != '?']
        terms.append('(' + ' * '.join(factors) + ')' if factors else '1')
    return ' + '.join(terms)


def prime_cubes(table, count, value):
    """Prime implicants of the inputs for which the table gives value, as table rows."""
    memo = {}

    def inside(cube):
        if cube in memo:
            return memo[cube]
        if '?' in cube:
            position = cube.index('?')
            result = inside(cube[:position] + '0' + cube[position + 1:]) and \
                inside(cube[:position] + '1' + cube[position + 1:])
        else:
            result = table[int(cube, 2)] == value
        memo[cube] = result
        return result

    primes = []
    for cube in itertools.product('01?', repeat=count):
        cube = ''.join(cube)
        if not inside(cube):
            continue
        larger = any(inside(cube[:position] + '?' + cube[position + 1:])
                     for position, level in enumerate(cube) if level != '?')
        if not larger:
            primes.append(cube)
    return primes


def instances(netlist, cells):
    """Lines of a netlist, with every instance of a modelled cell read into its connections."""
    module = None
    with open(netlist) as source:
        lines = iter(source)
        for line in lines:
            if line.startswith('module '):
                module = line.split()[1].split('(')[0]
            instance = INSTANCE.match(line.rstrip('\n'))
            if not instance or instance.group(2) not in cells:
                yield module, line, None
                continue
            indent, cell, name = instance.groups()
            connections = {}
            for body in lines:
                if body.strip() == ');':
                    break
                connection = CONNECTION.match(body.rstrip('\n'))
                if not connection:
                    raise ValueError(f'{netlist}: cannot read "{body.strip()}" in {name}')
                connections[connection.group(1)] = connection.group(2).lstrip()
            yield module, line, (indent, cells[cell], name, connections)


def tied_nets(netlist, cells):
    """Nets of each module that a tie cell or a constant holds, with their values."""
    ties = {name: cell for name, cell in cells.items() if not cell.inputs and cell.outputs}
    tied = {}
    for module, _line, instance in instances(netlist, ties):
        if instance:
            _indent, cell, _name, connections = instance
            for pin, net in connections.items():
                tied.setdefault(module, {})[net.strip()] = cell.functions[pin].value({})
    return tied


def rewrite(netlist, output, cells, inline=False):
    """Replace every instance of a modelled cell by its primitives or by inline statements."""
    count = 0
    tied = tied_nets(netlist, cells) if inline else {}

    with open(output, 'w') as out:
        out.write('`timescale 1ns / 1ps\n')
        for module, line, instance in instances(netlist, cells):
            if not instance:
                # source attributes cost Icarus about a tenth of its memory and are of no use here
                if not ATTRIBUTES.match(line):
                    out.write(line)
                continue
            indent, cell, name, connections = instance
            count += 1
            if inline:
                out.writelines(cell.statements(name, connections, indent, tied.get(module, {})))
                continue
            state = []
            if cell.rows is not None:
                node = label(name, f'__{cell.var}')
                sources = [connections.get(port) or "1'bz" for port in cell.inputs]
                out.write(f'{indent}wire {node};\n')
                out.write(f"{indent}{cell.state_primitive_name()} {FLOP_DELAY} "
                          f"{label(name, f'__{cell.var}_node')} ({node}, {', '.join(sources)});\n")
                state = [node]
            for pin, primitive in cell.primitive_names().items():
                target = connections.get(pin, '')
                if not target:
                    continue
                if not cell.inputs:
                    out.write(f"{indent}assign {target} = {cell.functions[pin].verilog()};\n")
                    continue
                sources = [connections.get(port) or "1'bz" for port in cell.inputs] + state
                delay = f' {FLOP_DELAY}' if cell.state and not state else ''
                out.write(f"{indent}{primitive}{delay} {label(name, f'__{pin}')} "
                          f"({target}, {', '.join(sources)});\n")
    return count


def private_modules(path, top):
    """Give every module of a netlist but its top a name of its own, in place.

    A submodule of a unit netlist may carry the name of an RTL module, which would then take the
    place of that module wherever the RTL around the netlist uses it, with other parameters.
    """
    with open(path) as text:
        lines = text.readlines()
    names = {line.split()[1].split('(')[0] for line in lines if line.startswith('module ')}
    names.discard(top)

    def renamed(name):
        return '\\' + top + '__' + name[1:] if name.startswith('\\') else top + '__' + name

    count = 0
    with open(path, 'w') as out:
        for line in lines:
            if line.startswith('module '):
                name = line.split()[1].split('(')[0]
                if name in names:
                    line = line.replace(name, renamed(name), 1)
                    count += 1
            else:
                instance = INSTANCE.match(line.rstrip('\n'))
                if instance and instance.group(2) in names:
                    indent, name = instance.group(1), instance.group(2)
                    line = indent + renamed(name) + line[len(indent) + len(name):]
            out.write(line)
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument('liberty', nargs='+')
    parser.add_argument('--modules', help='file for the module form')
    parser.add_argument('--suffix', default='', help='appended to every module name')
    parser.add_argument('--primitives', help='file for the primitive form')
    parser.add_argument('--netlist', help='netlist to rewrite onto the primitives')
    parser.add_argument('--netlist-out', help='rewritten netlist')
    parser.add_argument('--inline', action='store_true',
                        help='rewrite onto continuous assignments and always blocks instead')
    parser.add_argument('--vendor', action='store_true',
                        help='keep the cell instances, for the vendor models')
    parser.add_argument('--private', metavar='TOP',
                        help='rename every module of the rewritten netlist but TOP')
    options = parser.parse_args()

    liberty = {}
    for path in options.liberty:
        liberty.update(read_cells(path))
    cells = {name: Cell(liberty[name]) for name in sorted(liberty)}
    tables = sum(1 for cell in cells.values() if cell.rows is not None)
    print(f'{len(cells)} cells modelled, {tables} of them from state tables')

    header = (f'// generated by cell_models.py from {len(options.liberty)} Liberty files, '
              'do not edit\n`timescale 1ns / 1ps\n\n')
    if options.modules:
        with open(options.modules, 'w') as out:
            out.write(header)
            for cell in cells.values():
                out.write(cell.module(options.suffix) + '\n')
    if options.primitives:
        with open(options.primitives, 'w') as out:
            out.write(header)
            for cell in cells.values():
                for primitive in cell.primitives():
                    if primitive:
                        out.write(primitive + '\n')
    if options.netlist and options.vendor:
        shutil.copyfile(options.netlist, options.netlist_out)
    elif options.netlist:
        count = rewrite(options.netlist, options.netlist_out, cells, options.inline)
        form = 'inline' if options.inline else 'on primitives'
        print(f'{options.netlist_out}: {count} cell instances {form}')
    if options.netlist and options.private:
        count = private_modules(options.netlist_out, options.private)
        print(f'{options.netlist_out}: {count} modules renamed, {options.private} kept')
    return 0


if __name__ == '__main__':
    sys.exit(main())
