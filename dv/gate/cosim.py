#!/usr/bin/env python3
"""Simulate a gate netlist too large for one Icarus process as one process per unit.

split: every module instance directly below the top module becomes a child. Each child is its own
Icarus simulation of the unit's gate netlist, driven through a pair of named pipes. The top module
stays with the testbench in the root simulator, where each child instance is replaced by a stub
that sends the unit its inputs whenever they change and its clock edges, and drives the outputs
the unit returns. Values cross the pipes as 0, 1, x and z, so x survives between units.

build: compile the children with Icarus, several at a time.

run: start the children, run the root command, and stop the children when the root ends.
"""

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time

MODULE_START = re.compile(r'^module (\\\S+ |\S+)\s*\(')
INSTANCE_START = re.compile(r'^  (\\\S+|\S+) +(\\\S+ |\S+) \($')
PORT = re.compile(r'^  (input|output|inout) (?:\[(\d+):(\d+)\] )?(\\\S+ |\S+);$')
FLOP = re.compile(r'^  always @\(posedge \S+\) (\\\S+ |\S+) <= ', re.M)
CLOCK = 'clk'
ROOT_GRACE = 60


class CosimError(Exception):
    pass


def read_modules(path):
    modules = {}
    order = []
    with open(path) as handle:
        name = None
        for line in handle:
            if name is None:
                start = MODULE_START.match(line)
                if start:
                    name = start.group(1).strip()
                    body = [line]
                continue
            body.append(line)
            if line.startswith('endmodule'):
                modules[name] = ''.join(body)
                order.append(name)
                name = None
    return modules, order


def instances(body):
    found = []
    for line in body.splitlines()[1:]:
        start = INSTANCE_START.match(line)
        if start:
            found.append((start.group(1), start.group(2).strip()))
    return found


def ports(body):
    found = []
    for line in body.splitlines():
        port = PORT.match(line)
        if port:
            direction, high, low, name = port.groups()
            if direction == 'inout':
                raise CosimError('inout port %s' % name)
            width = 1 if high is None else abs(int(high) - int(low)) + 1
            found.append((direction, name.strip(), width, line.strip()))
    return found


def ident(name):
    return name + ' ' if name.startswith('\\') else name


def subtree(modules, top):
    seen = []
    stack = [top]
    while stack:
        name = stack.pop()
        if name in seen or name not in modules:
            continue
        seen.append(name)
        stack.extend(kind for kind, _ in instances(modules[name]))
    return seen


def split(args):
    modules, order = read_modules(args.netlist)
    if args.top not in modules:
        raise CosimError('top module %s not in %s' % (args.top, args.netlist))
    top_body = modules[args.top]
    children = [(kind, inst) for kind, inst in instances(top_body) if kind in modules]
    if not children:
        raise CosimError('%s has no module instances to split off' % args.top)
    os.makedirs(args.dir, exist_ok=True)
    pipes = os.path.abspath(args.pipes or args.dir)
    with open(os.path.join(args.dir, 'pipes'), 'w') as out:
        out.write(pipes + '\n')

    stubs = []
    renamed = {}
    table = []
    for index, (kind, inst) in enumerate(children):
        child = 'c%02d' % index
        unit_ports = ports(modules[kind])
        if not any(d == 'input' and n == CLOCK for d, n, _, _ in unit_ports):
            raise CosimError('%s has no %s input' % (kind, CLOCK))
        inputs = [(n, w) for d, n, w, _ in unit_ports if d == 'input' and n != CLOCK]
        outputs = [(n, w) for d, n, w, _ in unit_ports if d == 'output']
        if not inputs or not outputs:
            raise CosimError('%s needs inputs besides %s and outputs' % (kind, CLOCK))
        # a unit sees only rising edges, each as a clock pulse of its own
        if any('negedge' in modules[name] for name in subtree(modules, kind)):
            raise CosimError('%s has a falling-edge process' % kind)
        stub = 'glg_cosim_stub_%s' % child
        renamed[inst] = stub
        stubs.append(stub_text(stub, unit_ports, inputs, outputs, os.path.join(pipes, child)))
        write_child(args, modules, kind, child, unit_ports, inputs, outputs)
        table.append('%s %s %s\n' % (child, inst, kind))

    with open(os.path.join(args.dir, 'root.v'), 'w') as out:
        out.write('// written by dv/gate/cosim.py: the top module with each unit replaced by a stub\n')
        for line in top_body.splitlines(True):
            start = INSTANCE_START.match(line)
            if start and start.group(2).strip() in renamed:
                line = '  %s %s (\n' % (renamed[start.group(2).strip()], start.group(2))
            out.write(line)
        out.write('\n')
        out.writelines(stubs)
    with open(os.path.join(args.dir, 'children.txt'), 'w') as out:
        out.writelines(table)
    print('%d children of %s written to %s' % (len(children), args.top, args.dir))


def concat(names):
    return '{%s}' % ', '.join(ident(n) for n, _ in names)


def stub_text(stub, unit_ports, inputs, outputs, pipe):
    out_width = sum(w for _, w in outputs)
    header = ', '.join(ident(n) for _, n, _, _ in unit_ports)
    text = ['module %s (%s);\n' % (stub, header)]
    text += ['  %s\n' % declaration for _, _, _, declaration in unit_ports]
    text.append('''
  reg [{ow}:0] settled;
  reg [{ow}:0] reply;
  reg [{lw}:0] line;
  reg [31:0] edges;
  reg [31:0] sent_edges;
  reg [{iw}:0] sent_inputs;
  integer to_child;
  integer from_child;
  integer status;

  assign {outs} = settled;

  task automatic connect;
    if (to_child == 0) begin
      to_child = $fopen("{pipe}.in", "w");
      from_child = $fopen("{pipe}.out", "r");
    end
  endtask

  initial begin
    edges = 0;
    sent_edges = 32'hffffffff;
    to_child = 0;
  end

  always @(posedge clk) begin
    connect();
    $fwrite(to_child, "P\\n");
    $fflush(to_child);
    edges <= edges + 1;
  end

  // the unit answers every change of its inputs and every clock edge
  always @* begin
    if (edges != sent_edges || {ins} !== sent_inputs) begin
      connect();
      $fwrite(to_child, "I %0d %b\\n", edges, {ins});
      $fflush(to_child);
      status = $fgets(line, from_child);
      status = $sscanf(line, "%b", reply);
      sent_edges = edges;
      sent_inputs = {ins};
      settled = reply;
    end
  end

endmodule

'''.format(ow=out_width - 1, iw=max(sum(w for _, w in inputs), 1) - 1, lw=8 * (out_width + 2) - 1,
           outs=concat(outputs), pipe=pipe, ins=concat(inputs)))
    return ''.join(text)


def write_child(args, modules, kind, child, unit_ports, inputs, outputs):
    in_width = sum(w for _, w in inputs)
    out_width = sum(w for _, w in outputs)
    connections = ['    .%s(%s)' % (ident(CLOCK), CLOCK)]
    for vector, names in (('inputs', inputs), ('outputs', outputs)):
        offset = sum(w for _, w in names)
        for name, width in names:
            offset -= width
            connections.append('    .%s(%s[%d:%d])' % (ident(name), vector, offset + width - 1, offset))
    harness = '''`timescale 1ns / 1ps

module glg_cosim_child;
  reg clk;
  reg [{iw}:0] inputs;
  wire [{ow}:0] outputs;
  reg [{lw}:0] line;
  reg [31:0] edges;
  reg [8*512-1:0] from_path;
  reg [8*512-1:0] to_path;
  integer from_root;
  integer to_root;
  integer status;
  integer requests;

  {kind} u_unit (
{connections}
  );

  initial begin
    clk = 1'b0;
    requests = 0;
    if (!$value$plusargs("from=%s", from_path) || !$value$plusargs("to=%s", to_path)) begin
      $display("cosim child: +from and +to are required");
      $finish(1);
    end
    from_root = $fopen(from_path, "r");
    to_root = $fopen(to_path, "w");
    forever begin
      status = $fgets(line, from_root);
      if (status == 0) begin
        $display("cosim child {child}: %0d requests", requests);
        $finish;
      end
      requests = requests + 1;
      if ($sscanf(line, "I %d %b", edges, inputs) == 2) begin
        #1;
        $fwrite(to_root, "%b\\n", outputs);
        $fflush(to_root);
      end else begin
        clk = 1'b1;
        #1;
        clk = 1'b0;
        #1;
      end
    end
  end

endmodule
'''.format(iw=max(in_width, 1) - 1, ow=out_width - 1, lw=8 * (in_width + 32) - 1, kind=ident(kind),
           connections=',\n'.join(connections), child=child)
    with open(os.path.join(args.dir, child + '.v'), 'w') as out:
        out.write('// written by dv/gate/cosim.py: unit %s of the split netlist\n' % kind)
        out.write(harness)
        out.write('\n')
        for name in subtree(modules, kind):
            out.write(with_flop_init(modules[name]))
            out.write('\n')


def with_flop_init(body):
    """The module with an initial block that sets every flop from a seed given as plusarg
    glg_flop_init, and leaves them at x without the plusarg."""
    flops = FLOP.findall(body)
    if not flops:
        return body
    text = ['  integer glg_flop_seed;\n', '  initial\n',
            '    if ($value$plusargs("glg_flop_init=%d", glg_flop_seed)) begin\n']
    text += ['      %s = $random(glg_flop_seed);\n' % ident(name.strip()) for name in flops]
    text.append('    end\n')
    end = body.rindex('endmodule')
    return body[:end] + ''.join(text) + body[end:]


def build_child(directory, child, models):
    source = os.path.join(directory, child + '.v')
    log = os.path.join(directory, child + '.build.log')
    command = ['/usr/bin/time', '-f', 'compile %e s %M KB', 'iverilog', '-g2012', '-s', 'glg_cosim_child',
               '-o', os.path.join(directory, child + '.vvp'), source] + models
    with open(log, 'w') as out:
        status = subprocess.call(command, stdout=out, stderr=subprocess.STDOUT)
    with open(log) as handle:
        text = handle.read()
    measured = re.search(r'compile ([\d.]+) s (\d+) KB', text)
    return child, status, text, measured


def build(args):
    with open(os.path.join(args.dir, 'children.txt')) as handle:
        table = [line.split() for line in handle if line.strip()]
    table.sort(key=lambda row: -os.path.getsize(os.path.join(args.dir, row[0] + '.v')))
    start = time.time()
    failed = []
    peak = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(build_child, args.dir, row[0], args.models) for row in table]
        for job in concurrent.futures.as_completed(jobs):
            child, status, text, measured = job.result()
            if status != 0 or not measured:
                failed.append(child)
                print('cosim: %s failed to compile:\n%s' % (child, text[-2000:]))
                continue
            peak = max(peak, int(measured.group(2)))
            print('cosim: %s compiled in %s s, %.2f GB' % (child, measured.group(1), int(measured.group(2)) / 1048576.0))
    print('cosim: %d children compiled in %.0f s, %d at a time, largest compile %.2f GB'
          % (len(table), time.time() - start, args.jobs, peak / 1048576.0))
    return 1 if failed else 0


def process_rss(pids):
    total = 0
    for pid in pids:
        try:
            with open('/proc/%d/status' % pid) as handle:
                for line in handle:
                    if line.startswith('VmRSS:'):
                        total += int(line.split()[1])
        except OSError:
            pass
    return total


def descendants(pid):
    found = [pid]
    for proc in os.listdir('/proc'):
        if proc.isdigit():
            try:
                with open('/proc/%s/stat' % proc) as handle:
                    parent = int(handle.read().rsplit(')', 1)[1].split()[1])
            except (OSError, IndexError, ValueError):
                continue
            if parent == pid:
                found.extend(descendants(int(proc)))
    return found


def run(args):
    with open(os.path.join(args.dir, 'children.txt')) as handle:
        table = [line.split() for line in handle if line.strip()]
    with open(os.path.join(args.dir, 'pipes')) as handle:
        pipes = handle.read().strip()
    os.makedirs(pipes, exist_ok=True)
    children = []
    for child, _, _ in table:
        for end in ('in', 'out'):
            path = os.path.join(pipes, '%s.%s' % (child, end))
            if os.path.exists(path):
                os.remove(path)
            os.mkfifo(path)
    for child, inst, _ in table:
        log = open(os.path.join(args.dir, child + '.log'), 'w')
        process = subprocess.Popen(
            ['vvp', '-n', os.path.join(args.dir, child + '.vvp'),
             '+from=%s' % os.path.join(pipes, child + '.in'), '+to=%s' % os.path.join(pipes, child + '.out')]
            + args.child_arg,
            stdout=log, stderr=subprocess.STDOUT)
        children.append((child, inst, process))

    start = time.time()
    root = subprocess.Popen(args.command, start_new_session=True)
    peak = 0
    failed = None
    # A child also ends, with status 0, when the root's simulator closes its pipes, which
    # can be a while before the root command itself returns (cocotb writes its results
    # after the simulator exits). So a child that ends cleanly fails the run only if the
    # root has not returned within ROOT_GRACE seconds of it.
    ended = None
    while root.poll() is None:
        pids = [p.pid for _, _, p in children] + descendants(root.pid)
        peak = max(peak, process_rss(pids))
        for child, inst, process in children:
            if process.poll() is None or failed is not None:
                continue
            if process.returncode != 0:
                failed = '%s (%s) ended while the root ran, status %d' % (child, inst, process.returncode)
            elif ended is None:
                ended = (child, inst, time.time())
        if failed is None and ended is not None and time.time() - ended[2] > ROOT_GRACE:
            failed = '%s (%s) ended while the root ran, which did not return within %d s' % (
                ended[0], ended[1], ROOT_GRACE)
        if failed or (args.timeout and time.time() - start > args.timeout):
            failed = failed or 'time-out after %d s' % args.timeout
            os.killpg(root.pid, signal.SIGTERM)
            break
        time.sleep(1)
    status = root.wait()

    for child, inst, process in children:
        try:
            process.wait(timeout=30)
        except subprocess.TimeoutExpired:
            process.kill()
            process.wait()
            failed = failed or '%s (%s) did not stop after the root ended' % (child, inst)
    for child, _, _ in table:
        for end in ('in', 'out'):
            os.remove(os.path.join(pipes, '%s.%s' % (child, end)))
    print('cosim: %d children, %.0f s, peak memory of root and children together %.2f GB'
          % (len(children), time.time() - start, peak / 1048576.0))
    if failed:
        print('cosim: FAIL %s' % failed)
        return 1
    bad = [c for c, _, p in children if p.returncode != 0]
    if bad:
        print('cosim: FAIL children ended with errors: %s' % ' '.join(bad))
        return 1
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    commands = parser.add_subparsers(dest='command_name', required=True)
    split_parser = commands.add_parser('split')
    split_parser.add_argument('--netlist', required=True)
    split_parser.add_argument('--top', required=True)
    split_parser.add_argument('--dir', required=True)
    split_parser.add_argument('--pipes', help='folder of the named pipes, by default --dir')
    build_parser = commands.add_parser('build')
    build_parser.add_argument('--dir', required=True)
    build_parser.add_argument('--jobs', type=int, default=2)
    build_parser.add_argument('models', nargs='*', help='simulation models of the macros')
    run_parser = commands.add_parser('run')
    run_parser.add_argument('--dir', required=True)
    run_parser.add_argument('--timeout', type=int, default=0)
    run_parser.add_argument('--child-arg', action='append', default=[], help='plusarg for every child')
    run_parser.add_argument('command', nargs=argparse.REMAINDER)
    args = parser.parse_args()
    if args.command_name == 'split':
        split(args)
        return 0
    if args.command_name == 'build':
        return build(args)
    if args.command and args.command[0] == '--':
        args.command = args.command[1:]
    if not args.command:
        raise CosimError('no root command')
    return run(args)


if __name__ == '__main__':
    try:
        sys.exit(main())
    except CosimError as error:
        sys.exit('cosim: %s' % error)
