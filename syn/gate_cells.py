#!/usr/bin/env python3
"""Functional models of the standard cells a synthesized netlist uses, from the cells' Liberty
views, for the Verilator gate-level build of make pnr-gate (syn/pnr_gate.sh).

Usage: gate_cells.py NETLIST OUT LIB...   (LIB: .lib or .lib.gz)
With GATE_CELLS_BENCH=<file>, also writes an Icarus bench that compares every model written
against the platform's Verilog model of the same cell (read beside it): a combinational cell on
every input combination, a sequential one on 4,096 random input steps wherever the platform
model's output is known. It prints CELLS PASSED, or CELLS FAILED with the first differing cell.

The platform's Verilog models describe a cell as a network of gate primitives and a flop as a
table primitive with notifier and X-handling inputs, several variables per cell; on a netlist of
about 200,000 cells that is what makes the Verilator build large. A Liberty view gives each
output as one Boolean function, so each model written here is one continuous assignment per
output pin (combinational cells), one clocked register (ff groups, with their asynchronous clear
and preset), one level-sensitive register (latch groups) or the latch and AND of an integrated
clock gate (clock_gating_integrated_cell latch_posedge_precontrol). Models are two-state: the
X checks of the netlist are made by the Icarus reset check with the platform's Verilog models.

Only the cells the netlist instantiates are written. A cell type of the netlist that is neither
a module of the netlist nor a Liberty cell is listed in OUT's error and fails the run (exit 1),
except the names given in the environment variable GATE_CELLS_EXTERNAL (space separated: the
register-file macros, which have the project's own models). A Liberty construct this script does
not know (a statetable outside an integrated clock gate, an ff with a clear and preset conflict
other than both low, a three-state pin) fails the run too.
"""
import gzip
import os
import re
import sys

TOKEN = re.compile(r'\s*(\(|\)|[A-Za-z_]\w*|!|[*&+|^]|[01])')
VERILOG = {'!': '~', '*': ' & ', '&': ' & ', '+': ' | ', '|': ' | ', '^': ' ^ ', '0': "1'b0",
           '1': "1'b1"}


def opener(path):
    return gzip.open(path, 'rt') if path.endswith('.gz') else open(path)


def to_verilog(expr, cell):
    """A Liberty Boolean function (!, *, &, juxtaposition as AND, +, |, ^, 0, 1) in Verilog.
    Any other construct (the postfix negation ', for one) fails."""
    out = []
    pos = 0
    prev_operand = False
    expr = expr.strip()
    while pos < len(expr):
        m = TOKEN.match(expr, pos)
        if not m:
            raise ValueError(f'{cell}: cannot read function "{expr}"')
        tok = m.group(1)
        is_name = tok[0].isalpha() or tok[0] == '_'
        if prev_operand and (is_name or tok in ('(', '!', '0', '1')):
            out.append(' & ')
        out.append(VERILOG.get(tok, tok))
        prev_operand = is_name or tok in (')', '0', '1')
        pos = m.end()
    return ''.join(out)


def read_liberty(paths, wanted):
    """Cells named in wanted: {name: {'pins': [(name, dir, attrs)], 'groups': [...],
    'attrs': {...}}}."""
    cells = {}
    for path in paths:
        with opener(path) as f:
            text = f.read()
        # Line continuations and comments.
        text = re.sub(r'/\*.*?\*/', '', text, flags=re.S).replace('\\\n', ' ')
        stack = []  # (kind, name, dict)
        for line in text.split('\n'):
            line = line.strip()
            if not line:
                continue
            m = re.match(r'(\w+)\s*\(([^)]*)\)\s*\{', line)
            if m:
                kind, arg = m.group(1), m.group(2).strip().strip('"')
                node = {'kind': kind, 'arg': arg, 'attrs': {}, 'children': []}
                if stack:
                    stack[-1]['children'].append(node)
                stack.append(node)
                if line.endswith('}'):
                    stack.pop()
                continue
            if line.startswith('}'):
                node = stack.pop()
                if node['kind'] == 'cell' and node['arg'] in wanted:
                    cells.setdefault(node['arg'], node)
                continue
            m = re.match(r'(\w+)\s*:\s*(.*?);?$', line)
            if m and stack:
                stack[-1]['attrs'][m.group(1)] = m.group(2).strip().strip('"')
    return cells


def model(cell):
    name = cell['arg']
    pins = [c for c in cell['children'] if c['kind'] == 'pin']
    ports = [p for p in pins if p['attrs'].get('direction') in ('input', 'output')]
    groups = [c for c in cell['children'] if c['kind'] in ('ff', 'latch', 'statetable')]
    lines = [f'module {name} (']
    decl = []
    for p in ports:
        if p['attrs'].get('three_state'):
            raise ValueError(f'{name}: three-state pin {p["arg"]}')
        decl.append(f'    {p["attrs"]["direction"]} wire {p["arg"]}')
    lines.append(',\n'.join(decl))
    lines.append(');')
    icg = cell['attrs'].get('clock_gating_integrated_cell')
    if icg:
        if icg != 'latch_posedge_precontrol':
            raise ValueError(f'{name}: clock gate kind {icg}')
        clk = [p['arg'] for p in ports if p['attrs'].get('clock_gate_clock_pin') == 'true']
        ena = [p['arg'] for p in ports if p['attrs'].get('clock_gate_enable_pin') == 'true']
        tst = [p['arg'] for p in ports if p['attrs'].get('clock_gate_test_pin') == 'true']
        out = [p['arg'] for p in ports if p['attrs'].get('clock_gate_out_pin') == 'true']
        if len(clk) != 1 or len(ena) != 1 or len(out) != 1 or len(tst) > 1:
            raise ValueError(f'{name}: clock gate pins not found')
        en = ' | '.join(ena + tst)
        # The latch is open while the clock is low, so the enable sampled before the rising
        # edge holds for the whole high phase: no glitch on the gated clock.
        lines.append('  reg en_q;')
        lines.append(f'  always @* if (!{clk[0]}) en_q = {en};')
        lines.append(f'  assign {out[0]} = {clk[0]} & en_q;')
        lines.append('endmodule')
        return '\n'.join(lines)
    if len(groups) > 1:
        raise ValueError(f'{name}: more than one state group')
    for g in groups:
        if g['kind'] == 'statetable':
            raise ValueError(f'{name}: statetable outside a clock gate')
        state, state_n = [s.strip() for s in g['arg'].split(',')]
        a = g['attrs']
        lines.append(f'  reg {state};')
        lines.append(f'  wire {state_n} = ~{state};')
        clear = a.get('clear')
        preset = a.get('preset')
        if clear and preset and (a.get('clear_preset_var1') != 'L'
                                 or a.get('clear_preset_var2') != 'L'):
            raise ValueError(f'{name}: clear and preset together other than both low')
        if g['kind'] == 'ff':
            lines.append(f'  wire ck_w = {to_verilog(a["clocked_on"], name)};')
            d = to_verilog(a['next_state'], name)
        else:
            lines.append(f'  wire ck_w = {to_verilog(a["enable"], name)};')
            d = to_verilog(a['data_in'], name)
        events = ['posedge ck_w']
        if clear:
            lines.append(f'  wire clr_w = {to_verilog(clear, name)};')
            events.append('posedge clr_w')
        if preset:
            lines.append(f'  wire pre_w = {to_verilog(preset, name)};')
            events.append('posedge pre_w')
        # A flop assigns with <=, a latch (level-sensitive, in an always @*) with =.
        asg = '<=' if g['kind'] == 'ff' else '='
        body = []
        if clear:
            body.append(f"if (clr_w) {state} {asg} 1'b0;")
        if preset:
            body.append(f"{'else ' if clear else ''}if (pre_w) {state} {asg} 1'b1;")
        if g['kind'] == 'ff':
            body.append(f"{'else ' if body else ''}{state} {asg} {d};")
            lines.append(f'  always @({" or ".join(events)}) begin')
        else:
            body.append(f"{'else ' if body else ''}if (ck_w) {state} {asg} {d};")
            lines.append('  always @* begin')
        lines += ['    ' + b for b in body]
        lines.append('  end')
    for p in ports:
        if p['attrs']['direction'] != 'output':
            continue
        func = p['attrs'].get('function') or p['attrs'].get('state_function')
        if func is None:
            raise ValueError(f'{name}: output {p["arg"]} has no function')
        lines.append(f'  assign {p["arg"]} = {to_verilog(func, name)};')
    lines.append('endmodule')
    return '\n'.join(lines)


def ports_of(cell):
    pins = [c for c in cell['children'] if c['kind'] == 'pin']
    ins = [p['arg'] for p in pins if p['attrs'].get('direction') == 'input']
    outs = [p['arg'] for p in pins if p['attrs'].get('direction') == 'output']
    return ins, outs


def clock_pins(cell):
    """Pins named by a cell's clock or enable (ff, latch, clock gate)."""
    names = set()
    for c in cell['children']:
        if c['kind'] == 'ff':
            names |= set(re.findall(r'\w+', c['attrs'].get('clocked_on', '')))
        elif c['kind'] == 'latch':
            names |= set(re.findall(r'\w+', c['attrs'].get('enable', '')))
        elif c['kind'] == 'pin' and c['attrs'].get('clock_gate_clock_pin') == 'true':
            names.add(c['arg'])
    return names


def bench(cells, names):
    """Icarus bench: each model (renamed NAME__lib) against the platform model NAME."""
    text = ['`timescale 1ns / 10ps', 'module gate_cells_check;', '  integer errors = 0;',
            '  integer compared = 0;']
    for i, name in enumerate(names):
        ins, outs = ports_of(cells[name])
        seq = any(c['kind'] in ('ff', 'latch', 'statetable') for c in cells[name]['children'])
        seq = seq or 'clock_gating_integrated_cell' in cells[name]['attrs']
        n = len(ins)
        text.append(f'  reg [{max(n, 1) - 1}:0] in{i} = 0;')
        text.append(f'  integer k{i};')
        for o in outs:
            text.append(f'  wire ref{i}_{o};')
            text.append(f'  wire lib{i}_{o};')
        conns = [f'.{p}(in{i}[{j}])' for j, p in enumerate(ins)]
        text.append(f'  {name} u_ref{i} (' + ', '.join(conns + [f'.{o}(ref{i}_{o})'
                                                             for o in outs]) + ');')
        text.append(f'  {name}__lib u_lib{i} (' + ', '.join(conns + [f'.{o}(lib{i}_{o})'
                                                                 for o in outs]) + ');')
        steps = 4096 if seq or n > 12 else 1 << n
        stim = f'in{i} = k{i};'
        if seq or n > 12:
            # Data and clock inputs change at different times, so no edge races its data.
            clocks = clock_pins(cells[name])
            mask = ''.join('1' if p in clocks else '0' for p in reversed(ins))
            stim = (f"in{i} = ($random & ~{n}'b{mask}) | (in{i} & {n}'b{mask}); #1; "
                    f"in{i} = ($random & {n}'b{mask}) | (in{i} & ~{n}'b{mask});")
        # A sequential model's state is X in Icarus until its first clock or enable; the
        # Verilator build is two-state, so only known states are compared.
        checks = ' '.join(
            f'if (ref{i}_{o} !== 1\'bx' + (f' && lib{i}_{o} !== 1\'bx' if seq else '') +
            ') begin compared = compared + 1; '
            f'if (ref{i}_{o} !== lib{i}_{o}) begin errors = errors + 1; '
            f'$display("CELLS FAILED: {name} {o} inputs %b: platform %b, model %b", in{i}, '
            f'ref{i}_{o}, lib{i}_{o}); end end'
            for o in outs)
        text.append('  initial begin')
        # Each cell in its own window of time (at most 3 x 4,096 steps).
        text.append(f'    #({i * 20000}); for (k{i} = 0; k{i} < {steps}; k{i} = k{i} + 1) begin '
                    f'{stim} #1; {checks} #1; end')
        text.append('  end')
    text.append(f'  initial begin #({len(names) * 20000 + 20000}); '
                'if (errors == 0 && compared > 0) $display("CELLS PASSED: %0d comparisons", '
                'compared); else if (errors == 0) $display("CELLS FAILED: nothing compared"); '
                '$finish; end')
    text.append('endmodule')
    return '\n'.join(text) + '\n'


def main():
    if len(sys.argv) < 4:
        print(__doc__.split('\n\n')[1])
        return 2
    netlist, out, libs = sys.argv[1], sys.argv[2], sys.argv[3:]
    external = set(os.environ.get('GATE_CELLS_EXTERNAL', '').split())
    with open(netlist) as f:
        text = f.read()
    defined = set(re.findall(r'^\s*module\s+(\w+)', text, flags=re.M))
    used = set(re.findall(r'^\s*(\w+)\s+(?:\\\S+|\w+)\s*\(', text, flags=re.M))
    used -= defined | external | {'module', 'input', 'output', 'wire', 'assign', 'reg'}
    cells = read_liberty(libs, used)
    missing = sorted(used - set(cells))
    if missing:
        print('gate_cells: no Liberty cell for ' + ' '.join(missing))
        return 1
    try:
        models = [model(cells[c]) for c in sorted(used)]
    except (ValueError, KeyError) as err:
        print(f'gate_cells: {err}')
        return 1
    with open(out, 'w') as f:
        f.write('// Generated by syn/gate_cells.py from the platform\'s Liberty views: functional '
                'models of\n// the cells the netlist uses (two-state, no timing). Do not edit.\n')
        f.write('\n\n'.join(models) + '\n')
    print(f'gate_cells: {len(models)} cell models written to {out}')
    bench_file = os.environ.get('GATE_CELLS_BENCH')
    if bench_file:
        with open(bench_file, 'w') as f:
            f.write('// Generated by syn/gate_cells.py: the cell models against the platform\'s.\n')
            for m in models:
                f.write(re.sub(r'^module (\w+)', r'module \1__lib', m, count=1) + '\n\n')
            f.write(bench(cells, sorted(used)))
    return 0


if __name__ == '__main__':
    sys.exit(main())
