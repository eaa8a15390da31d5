import argparse
import fnmatch
import json
import re
import sys

FLOPS = {"$dff", "$adff", "$sdff", "$dffe", "$adffe", "$sdffe", "$sdffce", "$aldff", "$aldffe", "$dffsr", "$dffsre"}
# enable and reset flops are left as muxes by proc, so only these have nothing in front of D
PLAIN_FLOPS = {"$dff", "$adff"}


def budget_entries(sdc, unit):
    text = open(sdc).read()
    entries = []
    for match in re.finditer(r"^flop_budget\s+(\{[^}]*\}|\S+)\s+(input|output)\s+\{([^}]*)\}", text, re.M):
        units = match.group(1).strip("{}").split()
        if units == ["*"] or unit in units:
            entries += [(units == ["*"], match.group(2), pattern) for pattern in match.group(3).split()]
    return entries


def nets(module):
    drivers = {}
    loads = {}
    for name, port in module["ports"].items():
        for bit in port["bits"]:
            if port["direction"] == "input":
                drivers[bit] = ("port", name)
            else:
                loads.setdefault(bit, []).append(("port", name))
    for name, cell in module["cells"].items():
        for pin, bits in cell["connections"].items():
            for bit in bits:
                if cell["port_directions"].get(pin) == "output":
                    drivers[bit] = (cell["type"], pin, name)
                else:
                    loads.setdefault(bit, []).append((cell["type"], pin, name))
    return drivers, loads


def layout_ports(modules, unit, wrapper):
    """Ports of the unit as laid out, each bit as (pin, index) of the unit's own ports."""
    if not wrapper:
        return None
    module = modules[wrapper]
    cell = next(cell for cell in module["cells"].values() if cell["type"].startswith(unit + "$"))
    pins = {bit: (pin, index) for pin, bits in cell["connections"].items()
            for index, bit in enumerate(bits) if not isinstance(bit, str)}
    return {name: (port["direction"], [pins.get(bit) for bit in port["bits"]])
            for name, port in module["ports"].items()}


def bit_faults(direction, bit, drivers, loads, instance):
    """The cell in the way of one parent net, or None where a flop faces the port."""
    if direction == "input":
        source = drivers.get(bit)
        return None if source and source[0] in FLOPS and source[1] == "Q" else source or "undriven"
    sinks = [sink for sink in loads.get(bit, []) if sink[-1] != instance]
    bad = [sink for sink in sinks if sink[0] not in PLAIN_FLOPS or sink[1] != "D"]
    return bad[0] if bad else None if sinks else "unloaded"


def check_port(direction, bits, drivers, loads, instance):
    faults = []
    reached = False
    for index, bit in enumerate(bits):
        if bit is None:
            faults.append((index, "a bit that is not a port of the unit"))
        elif not isinstance(bit, str):
            fault = bit_faults(direction, bit, drivers, loads, instance)
            if fault != "unloaded":
                reached = True
            if fault and fault != "unloaded":
                faults.append((index, fault))
    if not reached and not faults:
        faults.append((None, "no flop (constant or unloaded)"))
    return faults


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--json", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--wrapper", default="")
    parser.add_argument("--instance", action="append", required=True)
    parser.add_argument("--sdc", required=True)
    args = parser.parse_args()

    modules = json.load(open(args.json))["modules"]
    parent = modules[args.top]
    drivers, loads = nets(parent)
    design = args.wrapper or args.unit
    entries = budget_entries(args.sdc, design)
    wrapped = layout_ports(modules, args.unit, args.wrapper)

    failed = 0
    for instance in args.instance:
        cell = parent["cells"].get(instance)
        if cell is None or not cell["type"].startswith(args.unit + "$"):
            kept = [name for name, cell in parent["cells"].items() if not cell["type"].startswith("$")]
            sys.exit(f"FAIL no instance {instance} of {args.unit} in {args.top}, kept: {' '.join(kept)}")
        own = {name: (cell["port_directions"][name], bits) for name, bits in cell["connections"].items()}
        if wrapped is None:
            ports = own
        else:
            ports = {name: (direction, [own[pin[0]][1][pin[1]] if pin else None for pin in pins])
                     for name, (direction, pins) in wrapped.items()}

        listed = set()
        for optional, direction, pattern in entries:
            names = [name for name, (port_direction, _) in ports.items()
                     if port_direction == direction and fnmatch.fnmatchcase(name, pattern)]
            if not names and not optional:
                print(f"FAIL {instance}: {direction} pattern {pattern} matches no port of {design}")
                failed += 1
            for name in names:
                listed.add(name)
                faults = check_port(direction, ports[name][1], drivers, loads, instance)
                if faults:
                    failed += 1
                    index, culprit = faults[0]
                    print(f"FAIL {instance}: {direction} {name}[{index}] meets {culprit}, {len(faults)} bits")

        direct = [name for name, (direction, bits) in ports.items() if name not in listed
                  and direction in ("input", "output") and not check_port(direction, bits, drivers, loads, instance)]
        print(f"{design} in {args.top}.{instance}: {len(listed)} ports listed ({' '.join(sorted(listed))})")
        if direct:
            print(f"  not listed, with a flop beside them: {' '.join(sorted(direct))}")
    print(f"{'FAIL' if failed else 'pass'} {design}: {failed} failures")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
