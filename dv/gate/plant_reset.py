#!/usr/bin/env python3
"""Copy the split gate netlist and remove the reset of the flop behind one output of one unit.

The flop keeps its value while rst_n is low instead of loading its reset value, so it leaves
reset at x. Only the copy is changed; the planted unit is compiled again in the copy.
"""

import argparse
import os
import re
import shutil
import subprocess
import sys

ASSIGN = re.compile(r'^  assign (\\\S+ |\S+) = (.*);$')
OPERAND = re.compile(r'^[~ (]*(\\\S+ |[A-Za-z_]\w*(?: ?\[\d+\])?)[ )]*$')
REG = re.compile(r'^  reg (\\\S+ |\S+) ;$')
FLOP = re.compile(r'^  always @\(posedge (\S+)\) (\\\S+ |\S+) +<= (.*);$')
INSTANCE = re.compile(r'^  (\\\S+|\S+) +(\\\S+ |\S+) \($')
PIN = re.compile(r'^    \.(\\\S+ |\w+)\((.*)\),?$')
OUTPUT = re.compile(r'^  output (?:\[\d+:\d+\] )?(\\\S+ |\S+);$')


def module_lines(lines, name):
    start = None
    for index, line in enumerate(lines):
        if start is None and line.startswith('module ') and line[7:].split('(')[0].strip() == name:
            start = index
        elif start is not None and line.startswith('endmodule'):
            return start, index
    sys.exit('plant_reset: module %s not found' % name)


def is_output(lines, module, port):
    try:
        first, last = module_lines(lines, module)
    except SystemExit:
        return False
    return any((OUTPUT.match(line.rstrip('\n')) or [None, None])[1] == port
               for line in lines[first:last] if line.startswith('  output'))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('--source', required=True, help='folder written by cosim.py split and build')
    parser.add_argument('--dir', required=True, help='folder of the copy')
    parser.add_argument('--unit', required=True, help='module name of the unit, before its instance suffix')
    parser.add_argument('--output', required=True, help='output port of the unit')
    parser.add_argument('models', nargs='*')
    args = parser.parse_args()

    if os.path.exists(args.dir):
        shutil.rmtree(args.dir)
    shutil.copytree(args.source, args.dir, ignore=shutil.ignore_patterns('*.log', '*.in', '*.out'))
    with open(os.path.join(args.dir, 'children.txt')) as handle:
        table = [line.split() for line in handle if line.strip()]
    matches = [row for row in table if row[2].lstrip('\\').split('$')[0] == args.unit]
    if len(matches) != 1:
        sys.exit('plant_reset: %d units named %s' % (len(matches), args.unit))
    child, instance, kind = matches[0]
    path = os.path.join(args.dir, child + '.v')
    with open(path) as handle:
        lines = handle.readlines()
    module = kind
    net = args.output
    chain = [net]
    while True:
        first, last = module_lines(lines, module)
        drivers, regs, flops, outputs = {}, set(), {}, {}
        instance_type = None
        for index in range(first, last):
            line = lines[index].rstrip('\n')
            assign = ASSIGN.match(line)
            if assign:
                drivers[assign.group(1).strip()] = assign.group(2)
            reg = REG.match(line)
            if reg:
                regs.add(reg.group(1).strip())
            flop = FLOP.match(line)
            if flop:
                flops[flop.group(2).strip()] = index
            start = INSTANCE.match(line)
            if start:
                instance_type = start.group(1)
            pin = PIN.match(line)
            if pin and instance_type:
                outputs.setdefault(pin.group(2).strip(), []).append((instance_type, pin.group(1).strip()))
        while net not in regs and net in drivers:
            operand = OPERAND.match(drivers[net])
            if not operand:
                sys.exit('plant_reset: %s = %s is logic, not a buffer of a flop' % (net, drivers[net]))
            net = operand.group(1).strip()
            chain.append(net)
        if net in regs:
            break
        driving = [(kind_, port) for kind_, port in outputs.get(net, []) if is_output(lines, kind_, port)]
        if len(driving) != 1:
            sys.exit('plant_reset: no single driver of %s in %s' % (net, module))
        module, net = driving[0]
        chain.append('%s.%s' % (module, net))
        if len(chain) > 100:
            sys.exit('plant_reset: no flop behind %s' % args.output)
    if not any(line.startswith('  input rst_n;') for line in lines[first:last]):
        sys.exit('plant_reset: %s has no rst_n' % module)
    index = flops[net]
    clock, state, value = FLOP.match(lines[index].rstrip('\n')).groups()
    lines[index] = '  always @(posedge %s) %s <= rst_n ? %s : %s;\n' % (clock, state, value, state)
    with open(path, 'w') as out:
        out.writelines(lines)
    print('plant_reset: %s %s, flop %s behind %s (through %s) holds its value in reset'
          % (child, instance, net, args.output, ' '.join(chain)))
    status = subprocess.call(['iverilog', '-g2012', '-s', 'glg_cosim_child', '-o',
                              os.path.join(args.dir, child + '.vvp'), path] + args.models)
    return status


if __name__ == '__main__':
    sys.exit(main())
