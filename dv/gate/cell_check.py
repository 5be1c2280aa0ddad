#!/usr/bin/env python3
"""Check the generated cell models and netlist rewrites against the vendor cell models."""

import argparse
import itertools
import os
import random
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import cell_models  # noqa: E402

SEQUENCE_STEPS = 4000
KNOWN_STEPS = 2000


# A combinational cell gets every input vector over 0, 1 and X, a flop or latch a seeded random
# sequence of single input changes, first over 0 and 1 and then with X.
def testbench(cells, seed):
    netlist = ['module cells_under_check (']
    ports = []
    body = []
    for index, cell in enumerate(cells):
        width = len(cell.inputs)
        ports.append(f'    input [{width - 1}:0] in_{index}')
        ports.append(f'    output [{len(cell.outputs) - 1}:0] out_{index}')
        body.append(f'  {cell.name} cell_{index} (')
        pins = [f'    .{pin}(in_{index}[{bit}])' for bit, pin in enumerate(cell.inputs)]
        pins += [f'    .{pin}(out_{index}[{bit}])' for bit, pin in enumerate(cell.outputs)]
        body.append(',\n'.join(pins))
        body.append('  );')
    netlist.append(',\n'.join(ports))
    netlist.append(');')
    netlist += body
    netlist.append('endmodule')

    bench = ['`timescale 1ns / 1ps', 'module tb_cell_check;', '  integer trace;']
    connections = []
    for index, cell in enumerate(cells):
        width = len(cell.inputs)
        bench.append(f'  reg [{width - 1}:0] in_{index};')
        bench.append(f'  wire [{len(cell.outputs) - 1}:0] out_{index};')
        connections.append(f'      .in_{index}(in_{index})')
        connections.append(f'      .out_{index}(out_{index})')
    bench.append('  cells_under_check u_cells (')
    bench.append(',\n'.join(connections))
    bench.append('  );')
    bench.append('  initial trace = $fopen("trace.txt", "w");')

    for index, cell in enumerate(cells):
        width = len(cell.inputs)
        bench.append(f'  initial begin : drive_{index}')
        bench.append('    integer vector, digit, rest, step, pin;')
        bench.append(f"    in_{index} = {{{width}{{1'bx}}}};")
        bench.append('    #1;')
        if not cell.state:
            bench.append(f'    for (vector = 0; vector < {3 ** width}; vector = vector + 1) begin')
            bench.append('      rest = vector;')
            bench.append(f'      for (digit = 0; digit < {width}; digit = digit + 1) begin')
            bench.append(f"        in_{index}[digit] = (rest % 3 == 0) ? 1'b0 : "
                         "(rest % 3 == 1) ? 1'b1 : 1'bx;")
            bench.append('        rest = rest / 3;')
            bench.append('      end')
            bench.append('      #1;')
            bench.append(f'      $fdisplay(trace, "{index} %0d %b %b", vector, in_{index}, '
                         f'out_{index});')
            bench.append('    end')
        else:
            # the sequence is written out here, so that every build sees the same one
            generator = random.Random(f'{seed}-{cell.name}')
            changes = []
            for step in range(SEQUENCE_STEPS):
                levels = '01' if step < KNOWN_STEPS else '01x01'
                changes.append((generator.randrange(width), generator.choice(levels)))
            bench.append(f'    $fdisplay(trace, "{index} 0 %b %b", in_{index}, out_{index});')
            for step, (pin, level) in enumerate(changes, start=1):
                bench.append(f"    in_{index}[{pin}] = 1'b{level}; #1 "
                             f'$fdisplay(trace, "{index} {step} %b %b", in_{index}, '
                             f'out_{index});')
        bench.append('  end')
    bench.append('  initial begin')
    bench.append(f'    #{max(SEQUENCE_STEPS, max(3 ** len(c.inputs) for c in cells)) + 10};')
    bench.append('    $fclose(trace);')
    bench.append('    $finish;')
    bench.append('  end')
    bench.append('endmodule')
    return '\n'.join(netlist) + '\n', '\n'.join(bench) + '\n'


def timed(command, folder, name, quiet=False):
    """Run a tool under /usr/bin/time and return its peak resident memory in MB."""
    memory = os.path.join(folder, f'{name}.memory')
    subprocess.run(['/usr/bin/time', '-f', '%M', '-o', memory] + command, cwd=folder, check=True,
                   stdout=subprocess.DEVNULL if quiet else None)
    with open(memory) as text:
        return int(text.read().split()[-1]) / 1024


def read_trace(folder):
    trace = {}
    with open(os.path.join(folder, 'trace.txt')) as text:
        for line in text:
            index, step, inputs, outputs = line.split()
            trace[(int(index), int(step))] = (inputs, outputs)
    return trace


def run(folder, sources, memory=None):
    os.makedirs(folder, exist_ok=True)
    build = timed(['iverilog', '-g2012', '-o', 'check.vvp', '-s', 'tb_cell_check'] + sources,
                  folder, 'build')
    simulation = timed(['vvp', '-n', 'check.vvp'], folder, 'run', quiet=True)
    if memory is not None:
        memory.append(f'iverilog {build:.0f} MB, vvp {simulation:.0f} MB')
    return read_trace(folder)


def run_verilator(folder, sources, memory):
    os.makedirs(folder, exist_ok=True)
    front = timed(['verilator', '--cc', '--exe', '--main', '--timing', '--timescale', '1ns/1ps',
                   '-Wno-fatal', '-Wno-lint', '-Wno-style', '-Wno-UNOPTFLAT', '--x-assign',
                   'unique', '--x-initial', 'unique', '-CFLAGS', '-O0', '--top-module',
                   'tb_cell_check', '-Mdir', 'obj', '-o', '../simulation'] + sources,
                  folder, 'verilator', quiet=True)
    build = timed(['make', '-C', 'obj', '-f', 'Vtb_cell_check.mk', '-j', '1'], folder, 'build',
                  quiet=True)
    simulation = timed(['./simulation'], folder, 'run', quiet=True)
    memory.append(f'verilator {front:.0f} MB, C++ build at -j1 {build:.0f} MB, simulation '
                  f'{simulation:.0f} MB')
    return read_trace(folder)


def expected_combinational(vendor, index, inputs_msb_first):
    """Vendor output for a vector with X, merged over the 0 and 1 vectors it stands for."""
    width = len(inputs_msb_first)
    results = set()
    choices = [(level,) if level in '01' else ('0', '1') for level in inputs_msb_first]
    for bits in itertools.product(*choices):
        vector = sum(int(bit) * 3 ** (width - 1 - position) for position, bit in enumerate(bits))
        results.add(vendor[(index, vector)][1])
    if len(results) == 1:
        return results.pop()
    merged = []
    for column in zip(*results):
        merged.append(column[0] if len(set(column)) == 1 else 'x')
    return ''.join(merged)


# A combinational output under X must be the vendor outputs of every 0 and 1 vector that the X
# inputs stand for, merged. A flop may never contradict a known vendor value, and must match it
# once every input is known. The two-state forms are compared on known inputs only.
def compare(cells, vendor, model, form, with_unknowns):
    failures = []
    sharper = 0
    duller = 0
    compared = 0
    for key, (inputs, outputs) in sorted(model.items()):
        index, step = key
        cell = cells[index]
        reference = vendor[key][1]
        known = 'x' not in inputs
        if not with_unknowns and (not known or (cell.state and step > KNOWN_STEPS)):
            continue
        compared += 1
        if not cell.state:
            expected = expected_combinational(vendor, index, inputs)
            if outputs != expected:
                failures.append(f'{form} {cell.name} inputs {inputs}: {outputs}, '
                                f'vendor {reference}, expected {expected}')
            sharper += sum(1 for got, ref in zip(outputs, reference) if ref == 'x' and got != 'x')
            continue
        for got, ref in zip(outputs, reference):
            if ref == 'x':
                sharper += got != 'x'
            elif got != ref and (got != 'x' or (known and step <= KNOWN_STEPS)):
                failures.append(f'{form} {cell.name} step {step}: {outputs}, vendor {reference}')
            elif got == 'x':
                duller += 1
    return failures, compared, sharper, duller


PORT = re.compile(r'^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?(\S+);')


def netlist_bench(netlist, top, cycles):
    """Random inputs on every cycle, with a reset at the start and one in the middle."""
    ports = []
    inside = False
    with open(netlist) as text:
        for line in text:
            if line.startswith(f'module {top}('):
                inside = True
            elif inside and line.startswith('endmodule'):
                break
            elif inside:
                port = PORT.match(line)
                if port:
                    width = int(port.group(2)) - int(port.group(3)) + 1 if port.group(2) else 1
                    ports.append((port.group(1), port.group(4), width))
    if not ports:
        raise ValueError(f'{netlist}: no ports of {top}')
    bench = ['`timescale 1ns / 1ps', 'module tb_cell_check;', '  integer trace, cycle;',
             "  reg [31:0] state = 32'h2545f491;", "  reg clk_i = 1'b0;", "  reg rst_ni = 1'b0;"]
    for direction, name, width in ports:
        if name in ('clk_i', 'rst_ni'):
            continue
        kind = 'reg' if direction == 'input' else 'wire'
        bench.append(f'  {kind} [{width - 1}:0] {name};')
    connections = ',\n'.join(f'      .{name}({name})' for _direction, name, _width in ports)
    bench += [f'  {top} u_netlist (', connections, '  );', '  always #1.25 clk_i = ~clk_i;']

    # a xorshift generator, so that Icarus and Verilator see the same inputs
    bench += ['  function automatic [31:0] shuffle(input [31:0] value);',
              '    reg [31:0] next;', '    begin', '      next = value ^ (value << 13);',
              '      next = next ^ (next >> 17);', '      shuffle = next ^ (next << 5);',
              '    end', '  endfunction']
    outputs = [name for direction, name, _width in ports if direction == 'output']
    inputs = [(name, width) for direction, name, width in ports
              if direction == 'input' and name not in ('clk_i', 'rst_ni')]
    bench += ['  initial begin', '    trace = $fopen("trace.txt", "w");',
              f'    for (cycle = 0; cycle < {cycles}; cycle = cycle + 1) begin',
              '      @(negedge clk_i);',
              f'      $fdisplay(trace, "0 %0d - %b", cycle, {{{", ".join(outputs)}}});',
              f"      rst_ni = !(cycle < 4 || (cycle >= {cycles // 2} && cycle < {cycles // 2 + 3}));"]
    for name, width in inputs:
        for word in range((width + 31) // 32):
            low = word * 32
            high = min(width, low + 32) - 1
            bench.append('      state = shuffle(state);')
            bench.append(f'      {name}[{high}:{low}] = state[{high - low}:0];')
    bench += ['    end', '    $fclose(trace);', '    $finish;', '  end', 'endmodule']
    return '\n'.join(bench) + '\n'


def check_netlist(options, by_name):
    """The rewritten netlist against the netlist on the vendor models, cycle by cycle."""
    folder = os.path.abspath(options.folder)
    os.makedirs(folder, exist_ok=True)
    netlist = os.path.abspath(options.netlist)
    with open(os.path.join(folder, 'tb_cell_check.v'), 'w') as out:
        out.write(netlist_bench(netlist, options.top, options.cycles))
    with open(os.path.join(folder, 'models.v'), 'w') as out:
        for cell in by_name.values():
            out.write(cell.module('') + '\n')
    with open(os.path.join(folder, 'primitives.v'), 'w') as out:
        for cell in by_name.values():
            for primitive in cell.primitives():
                if primitive:
                    out.write(primitive + '\n')
    count = cell_models.rewrite(netlist, os.path.join(folder, 'netlist_primitives.v'), by_name)
    cell_models.rewrite(netlist, os.path.join(folder, 'netlist_inline.v'), by_name, inline=True)
    extra = [os.path.abspath(path) for path in options.models]
    bench = [os.path.join(folder, 'tb_cell_check.v')] + extra
    memory = {form: [] for form in ('vendor models', 'primitive form', 'inline form',
                                    'module form', 'inline form in Verilator')}
    vendor = run(os.path.join(folder, 'vendor'), bench + [netlist] +
                 [os.path.abspath(path) for path in options.vendor], memory['vendor models'])
    traces = {
        'primitive form': run(os.path.join(folder, 'primitives'),
                              bench + ['../netlist_primitives.v', '../primitives.v'],
                              memory['primitive form']),
        'inline form': run(os.path.join(folder, 'inline'), bench + ['../netlist_inline.v'],
                           memory['inline form']),
        'module form': run(os.path.join(folder, 'modules'), bench + [netlist, '../models.v'],
                           memory['module form']),
        'inline form in Verilator': run_verilator(os.path.join(folder, 'verilator'),
                                                  bench + ['../netlist_inline.v'],
                                                  memory['inline form in Verilator']),
    }
    print(f'{options.top}: {count} cell instances, {options.cycles} cycles')
    for form, figures in memory.items():
        print(f'{form}: peak memory {", ".join(figures)}')
    status = 0
    for form, trace in traces.items():
        differing = []
        sharper = duller = compared = 0
        for key, (_inputs, reference) in sorted(vendor.items()):
            cycle = key[1]
            if key not in trace:
                differing.append(f'{form}: cycle {cycle} missing')
                continue
            # the two-state forms are compared once the first reset is over
            if form != 'primitive form' and cycle < 5:
                continue
            compared += 1
            outputs = trace[key][1]
            for got, ref in zip(outputs, reference):
                if ref != 'x' and got != ref and (got != 'x' or form != 'primitive form'):
                    differing.append(f'{form}: cycle {cycle} differs')
                    break
                sharper += ref == 'x' and got != 'x'
                duller += ref != 'x' and got == 'x'
        for line in differing[:10]:
            print(line)
        print(f'{form}: {compared} cycles compared, {len(differing)} differ, {sharper} output bits '
              f'known where the vendor models give X, {duller} unknown where they are known')
        status |= bool(differing)
    print('PASS netlist_check' if status == 0 else 'FAIL netlist_check')
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument('liberty', nargs='+')
    parser.add_argument('--vendor', nargs='+', required=True, help='vendor cell model files')
    parser.add_argument('--folder', required=True)
    parser.add_argument('--cells-from', help='check only the cells that this netlist uses')
    parser.add_argument('--seed', default='cell-check')
    parser.add_argument('--netlist', help='compare the forms of this netlist instead, cycle by cycle')
    parser.add_argument('--top', help='top module of --netlist, with ports clk_i and rst_ni')
    parser.add_argument('--cycles', type=int, default=2000)
    parser.add_argument('--models', nargs='*', default=[], help='models of the macros')
    options = parser.parse_args()

    liberty = {}
    for path in options.liberty:
        liberty.update(cell_models.read_cells(path))
    cells = []
    for name in sorted(liberty):
        cell = cell_models.Cell(liberty[name])
        if cell.inputs and cell.outputs:
            cells.append(cell)
    if options.cells_from:
        with open(options.cells_from) as text:
            used = set(re.findall(r'^\s*(\S+_ASAP7_75t_R)\s', text.read(), re.M))
        cells = [cell for cell in cells if cell.name in used]
    by_name = {cell.name: cell for cell in cells}
    if options.netlist:
        return check_netlist(options, {name: cell_models.Cell(liberty[name])
                                       for name in sorted(liberty)})

    folder = os.path.abspath(options.folder)
    os.makedirs(folder, exist_ok=True)
    netlist, bench = testbench(cells, options.seed)
    with open(os.path.join(folder, 'cells_under_check.v'), 'w') as out:
        out.write(netlist)
    with open(os.path.join(folder, 'tb_cell_check.v'), 'w') as out:
        out.write(bench)
    with open(os.path.join(folder, 'models.v'), 'w') as out:
        for cell in cells:
            out.write(cell.module('') + '\n')
    with open(os.path.join(folder, 'primitives.v'), 'w') as out:
        for cell in cells:
            for primitive in cell.primitives():
                out.write(primitive + '\n')
    cell_models.rewrite(os.path.join(folder, 'cells_under_check.v'),
                        os.path.join(folder, 'cells_under_check_primitives.v'), by_name)

    common = ['../tb_cell_check.v']
    vendor = run(os.path.join(folder, 'vendor'),
                 common + ['../cells_under_check.v'] + [os.path.abspath(f) for f in options.vendor])
    traces = {
        'module form': run(os.path.join(folder, 'modules'),
                           common + ['../cells_under_check.v', '../models.v']),
        'primitive form': run(os.path.join(folder, 'primitives'),
                              common + ['../cells_under_check_primitives.v', '../primitives.v']),
    }

    status = 0
    combinational = sum(1 for cell in cells if not cell.state)
    tables = sum(1 for cell in cells if cell.rows is not None)
    print(f'{len(cells)} cells checked ({combinational} combinational, '
          f'{len(cells) - combinational - tables} flops and latches, {tables} clock gates)')
    for form, trace in traces.items():
        if set(trace) != set(vendor):
            print(f'FAIL cell_check: {form} trace has {len(trace)} entries, vendor {len(vendor)}')
            status = 1
            continue
        failures, compared, sharper, duller = compare(cells, vendor, trace, form, form == 'primitive form')
        for line in failures[:20]:
            print(line)
        print(f'{form}: {compared} of {len(trace)} steps compared, {len(failures)} mismatches, {sharper} output bits '
              f'known where the vendor model gives X, {duller} unknown where it is known')
        status |= bool(failures)
    print('PASS cell_check' if status == 0 else 'FAIL cell_check')
    return status


if __name__ == '__main__':
    sys.exit(main())
