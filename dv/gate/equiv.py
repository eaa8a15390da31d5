#!/usr/bin/env python3
"""Check the split simulation of cosim.py against one simulation of the same netlist.

tb: write a testbench that drives a module of a rewritten netlist with random inputs, x inputs and
a reset, and writes every output at every falling clock edge, and a file with that module alone.
compare: compare two such traces, exactly or only where the reference is known.
"""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from cosim import CosimError, concat, ident, ports, read_modules  # noqa: E402

CYCLES = 400
RESET_START = 3
RESET_END = 9
RANDOM_START = 5


def testbench(args):
    modules, _ = read_modules(args.netlist)
    if args.top not in modules:
        raise CosimError('module %s not in %s' % (args.top, args.netlist))
    with open(args.module_out, 'w') as out:
        out.write(modules[args.top])
    unit_ports = ports(modules[args.top])
    inputs = [(n, w) for d, n, w, _ in unit_ports if d == 'input' and n not in ('clk', 'rst_n')]
    outputs = [(n, w) for d, n, w, _ in unit_ports if d == 'output']
    handshakes = [n for n, _ in inputs if 'valid' in n or 'ready' in n]
    text = ['`timescale 1ns / 1ps\n\nmodule tb_equiv;\n  reg clk;\n  reg rst_n;\n']
    text += ['  reg [%d:0] %s;\n' % (w - 1, ident(n)) for n, w in inputs]
    text += ['  wire [%d:0] %s;\n' % (w - 1, ident(n)) for n, w in outputs]
    connections = ',\n'.join('    .%s(%s)' % (ident(n), ident(n)) for n, _ in [('clk', 1), ('rst_n', 1)] + inputs + outputs)
    text.append('\n  %s u_dut (\n%s\n  );\n' % (ident(args.top), connections))
    text.append('''
  integer trace;
  integer cycle;
  integer bit_index;
  reg [31:0] state;

  // xorshift, the same sequence in every simulator
  function [31:0] next_random(input [31:0] value);
    reg [31:0] mixed;
    begin
      mixed = value ^ (value << 13);
      mixed = mixed ^ (mixed >> 17);
      next_random = mixed ^ (mixed << 5);
    end
  endfunction

  task randomize_inputs;
    begin
''')
    for name, width in inputs:
        text.append('      for (bit_index = 0; bit_index < %d; bit_index = bit_index + 32) begin\n' % width)
        text.append('        state = next_random(state);\n')
        text.append('        %s = {%s, state};\n' % (ident(name), ident(name)) if width > 32 else
                    '        %s = state;\n' % ident(name))
        text.append('      end\n')
    text.append('''    end
  endtask

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  initial begin
    trace = $fopen(`TRACE, "w");
    state = 32'h1234_5678;
    rst_n = 1'bx;
    for (cycle = 0; cycle < %d; cycle = cycle + 1) begin
      @(negedge clk);
      $fwrite(trace, "%%0d %%b\\n", cycle, %s);
      if (cycle == %d) rst_n = 1'b0;
      if (cycle == %d) rst_n = 1'b1;
      if (cycle >= %d) begin
        if (cycle %% 40 < 30) randomize_inputs;
        else begin
%s        end
      end
    end
    $fclose(trace);
    $finish;
  end

endmodule
''' % (CYCLES, concat(outputs), RESET_START, RESET_END, RANDOM_START,
       ''.join('          %s = 0;\n' % ident(n) for n in handshakes)))
    with open(args.out, 'w') as out:
        out.write(''.join(text))


def compare(args):
    with open(args.reference) as handle:
        reference = [line.split() for line in handle]
    with open(args.trace) as handle:
        trace = [line.split() for line in handle]
    if len(reference) != CYCLES or len(trace) != CYCLES:
        print('equiv: FAIL %d and %d cycles traced, %d expected' % (len(reference), len(trace), CYCLES))
        return 1
    compared = 0
    unknown = 0
    wrong = []
    for (cycle, expected), (_, seen) in zip(reference, trace):
        if len(expected) != len(seen):
            wrong.append(cycle)
            continue
        for want, got in zip(expected, seen):
            if want in '01' or args.exact:
                compared += 1
                if want != got:
                    wrong.append(cycle)
                    break
            if want not in '01':
                unknown += 1
    if wrong:
        print('equiv: FAIL outputs differ in %d cycles, first %s' % (len(wrong), ', '.join(map(str, wrong[:5]))))
        return 1
    print('equiv: PASS %d output bits over %d cycles agree%s, %d of them x or z in the reference'
          % (compared, CYCLES, '' if args.exact else ' where the reference is known', unknown))
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    commands = parser.add_subparsers(dest='command_name', required=True)
    tb_parser = commands.add_parser('tb')
    tb_parser.add_argument('--netlist', required=True)
    tb_parser.add_argument('--top', required=True)
    tb_parser.add_argument('--out', required=True)
    tb_parser.add_argument('--module-out', required=True)
    compare_parser = commands.add_parser('compare')
    compare_parser.add_argument('--reference', required=True)
    compare_parser.add_argument('--trace', required=True)
    compare_parser.add_argument('--exact', action='store_true', help='x and z must match too')
    args = parser.parse_args()
    if args.command_name == 'tb':
        testbench(args)
        return 0
    return compare(args)


if __name__ == '__main__':
    try:
        sys.exit(main())
    except CosimError as error:
        sys.exit('equiv: %s' % error)
