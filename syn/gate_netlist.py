#!/usr/bin/env python3
"""Rewrite a synthesized netlist for simulation, each standard cell as its liberty function.

A combinational cell becomes one continuous assign and a flop becomes a reg with an always
block and no initial value, so that it starts at x. The module hierarchy of the netlist is kept,
and modules whose rewritten text is the same apart from their names are written once.
"""

import argparse
import gzip
import hashlib
import re
import sys

GROUP = re.compile(r'\s*([A-Za-z_][\w]*)\s*\(([^)]*)\)\s*\{')
ATTRIBUTE = re.compile(r'[ \t]*([A-Za-z_][\w]*)[ \t]*:[ \t]*("(?:[^"\\]|\\.)*"|[^;\n]*?)[ \t]*(?:;|\n)')
CELL_START = re.compile(r'^  (\\\S+|\S+) +(\\\S+ |\S+) \($')
PIN = re.compile(r'^    \.(\w+)\((.*)\),?$')
MODULE_START = re.compile(r'^module (\\\S+ |\S+)\s*\(')
OPERATORS = {'!': '~', '*': '&', '&': '&', '+': '|', '|': '|', '^': '^', '(': '(', ')': ')'}
SUPPORTED_FF = {'next_state', 'clocked_on', 'power_down_function'}


class NetlistError(Exception):
    pass


def read_groups(text):
    """Liberty text as nested (kind, name, attributes, children) groups."""
    root = ('library', '', {}, [])
    stack = [root]
    pos = 0
    length = len(text)
    while pos < length:
        if text.startswith('/*', pos):
            pos = text.index('*/', pos) + 2
            continue
        char = text[pos]
        if char.isspace() or char == '\\':
            pos += 1
            continue
        if char == '}':
            stack.pop()
            pos += 1
            continue
        group = GROUP.match(text, pos)
        if group:
            node = (group.group(1), group.group(2).strip().strip('"'), {}, [])
            stack[-1][3].append(node)
            stack.append(node)
            pos = group.end()
            continue
        attribute = ATTRIBUTE.match(text, pos)
        if attribute:
            stack[-1][2][attribute.group(1)] = attribute.group(2).strip('"')
            pos = attribute.end()
            continue
        # complex attributes such as index_1 ("...") and values tables
        end = text.find(';', pos)
        brace = text.find('{', pos)
        if brace != -1 and brace < end:
            raise NetlistError('unparsed liberty text at offset %d: %r' % (pos, text[pos:pos + 60]))
        pos = end + 1
    return root


def liberty_expression(function, pins):
    """A liberty function as a verilog expression over {pin} placeholders."""
    tokens = re.findall(r'[A-Za-z_]\w*|[01]|[!*&+|^()\']|\S', function)
    out = []
    previous = None
    for token in tokens:
        operand = re.fullmatch(r'[A-Za-z_]\w*|[01]', token) is not None
        if token == "'":
            raise NetlistError('postfix inversion in %r' % function)
        if (operand or token in '(!') and previous is not None and (
                re.fullmatch(r'[A-Za-z_]\w*|[01]', previous) or previous == ')'):
            out.append('&')
        if operand:
            if token in ('0', '1'):
                out.append("1'b" + token)
            elif token in pins:
                out.append('{%s}' % token)
            else:
                raise NetlistError('unknown pin %s in %r' % (token, function))
        elif token in OPERATORS:
            out.append(OPERATORS[token])
        else:
            raise NetlistError('unknown token %r in %r' % (token, function))
        previous = token
    return ' '.join(out)


def read_cells(paths):
    cells = {}
    for path in paths:
        opener = gzip.open if path.endswith('.gz') else open
        with opener(path, 'rt') as handle:
            library = read_groups(handle.read())
        for library_group in library[3]:
            for cell in library_group[3]:
                if cell[0] == 'cell':
                    cells[cell[1]] = cell_model(cell)
    return cells


def cell_model(cell):
    """(kind, outputs, flop) of one cell; kind is comb, ff or None for cells left as instances."""
    _, name, _, children = cell
    pins = {child[1]: child for child in children if child[0] == 'pin'}
    ffs = [child for child in children if child[0] == 'ff']
    others = [child[0] for child in children if child[0] in ('latch', 'statetable', 'ff_bank', 'latch_bank')]
    inputs = {pin for pin, group in pins.items() if group[2].get('direction') == 'input'}
    outputs = {pin: group[2].get('function') for pin, group in pins.items()
               if group[2].get('direction') == 'output'}
    if others or len(ffs) > 1 or any(function is None for function in outputs.values()):
        return (None, name, None)
    if not ffs:
        return ('comb', {pin: liberty_expression(function, inputs) for pin, function in outputs.items()}, None)
    ff = ffs[0]
    state, state_inverted = [part.strip() for part in ff[1].split(',')]
    extra = set(ff[2]) - SUPPORTED_FF
    if extra:
        return (None, name, None)
    clock = ff[2]['clocked_on'].replace(' ', '')
    if clock in inputs:
        edge = ('posedge', clock)
    elif clock.startswith('!') and clock[1:] in inputs:
        edge = ('negedge', clock[1:])
    else:
        raise NetlistError('clock %r of %s' % (clock, name))
    next_state = liberty_expression(ff[2]['next_state'], inputs)
    flop_outputs = {}
    for pin, function in outputs.items():
        function = function.replace(' ', '')
        if function == state:
            flop_outputs[pin] = '{state}'
        elif function in (state_inverted, '!' + state, '!(%s)' % state):
            flop_outputs[pin] = '~{state}'
        else:
            raise NetlistError('output %s = %r of flop %s' % (pin, function, name))
    return ('ff', flop_outputs, (edge, next_state))


def fill(template, pins):
    def pin(match):
        if match.group(1) not in pins:
            raise NetlistError('input %s not connected' % match.group(1))
        return pins[match.group(1)]
    return re.sub(r'\{(\w+)\}', pin, template)


def rewrite_cell(cell_type, name, pins, model, out):
    kind, outputs, flop = model
    connections = {pin: '(%s )' % expression for pin, expression in pins.items() if expression}
    pins = {pin: expression for pin, expression in pins.items() if expression}
    if kind == 'comb':
        for pin, template in outputs.items():
            if pin in pins:
                out.append('  assign %s = %s;\n' % (pins[pin], fill(template, connections)))
        return
    (edge, clock), next_state = flop
    state = name + ' '
    out.append('  reg %s;\n' % state)
    out.append('  always @(%s %s) %s <= %s;\n' % (edge, pins[clock], state, fill(next_state, connections)))
    connections['state'] = state
    for pin, template in outputs.items():
        if pin in pins:
            out.append('  assign %s = %s;\n' % (pins[pin], fill(template, connections)))


def rewrite_modules(lines, cells, counts):
    """Yield the name and text of every module with its cells rewritten."""
    name = None
    body = []
    cell = None
    for line in lines:
        if name is None:
            start = MODULE_START.match(line)
            if start:
                name = start.group(1).strip()
                body = [line]
            continue
        if line.lstrip().startswith('(*') and line.rstrip().endswith('*)'):
            continue
        if cell is not None:
            if line.startswith('  );'):
                cell_type, cell_name, pins = cell
                rewrite_cell(cell_type, cell_name, pins, cells[cell_type], body)
                cell = None
                continue
            pin = PIN.match(line)
            if not pin:
                raise NetlistError('unparsed pin line in %s: %r' % (name, line))
            cell[2][pin.group(1)] = pin.group(2)
            continue
        start = CELL_START.match(line)
        if start and start.group(1) in cells and cells[start.group(1)][0] is not None:
            cell = (start.group(1), start.group(2).rstrip(), {})
            counts[start.group(1)] = counts.get(start.group(1), 0) + 1
            continue
        body.append(line)
        if line.startswith('endmodule'):
            yield name, ''.join(body)
            name = None
    if name is not None or cell is not None:
        raise NetlistError('netlist ends inside module %s' % name)


INSTANCE_LINE = re.compile(r'^  (\\\S+|\S+) +(\\\S+ |\S+) \($', re.MULTILINE)


def instance_types(body):
    return [match.group(1) for match in INSTANCE_LINE.finditer(body)]


def merge_modules(modules):
    """Map every module to the first module whose text, child modules merged, is the same."""
    order = list(modules)
    merged = {name: name for name in order}
    while True:
        seen = {}
        changed = False
        for name in order:
            text = rename_instances(modules[name].split('\n', 1)[1], merged)
            digest = hashlib.sha256(text.encode()).hexdigest()
            keep = seen.setdefault(digest, merged[name])
            if merged[name] != keep:
                merged[name] = keep
                changed = True
        if not changed:
            return merged


def rename_instances(body, merged):
    def rename(match):
        kind = merged.get(match.group(1), match.group(1))
        return match.group(0) if kind == match.group(1) else '  %s %s (' % (kind, match.group(2))
    return INSTANCE_LINE.sub(rename, body)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('--liberty', nargs='+', required=True)
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--out', required=True)
    parser.add_argument('--no-merge', action='store_true', help='write every module of the netlist')
    args = parser.parse_args()

    cells = read_cells(args.liberty)
    counts = {}
    modules = {}
    with open(args.netlist) as handle:
        for name, body in rewrite_modules(handle, cells, counts):
            if name in modules:
                raise NetlistError('module %s defined twice' % name)
            modules[name] = body

    left = set()
    for body in modules.values():
        for cell_type in instance_types(body):
            if cell_type not in modules:
                left.add(cell_type)
    unsupported = sorted(cell_type for cell_type in left if cell_type in cells)
    if unsupported:
        raise NetlistError('cells with no supported function: %s' % ' '.join(unsupported))
    merged = {name: name for name in modules} if args.no_merge else merge_modules(modules)
    kept = [name for name in modules if merged[name] == name]
    with open(args.out, 'w') as out:
        out.write('// written by syn/gate_netlist.py from the synthesized netlist\n')
        for name in kept:
            out.write(rename_instances(modules[name], merged))
            out.write('\n')

    flops = sum(count for cell_type, count in counts.items() if cells[cell_type][0] == 'ff')
    print('%d cells rewritten (%d flops), %d modules written of %d' % (
        sum(counts.values()), flops, len(kept), len(modules)))
    if left:
        print('left as instances: %s' % ' '.join(sorted(left)))


if __name__ == '__main__':
    try:
        main()
    except NetlistError as error:
        sys.exit('gate_netlist: %s' % error)
