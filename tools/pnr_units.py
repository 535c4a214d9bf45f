#!/usr/bin/env python3
"""Pairs the unit boxes of a top reference with the unit modules of a netlist that keeps them.

usage: pnr_units.py TOP REF NETLIST PARTS TOP_NETLIST UNIT..
"""
import re
import sys

INSTANCE = re.compile(r"^\s+(\S+)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
MODULE = re.compile(r"^module\s+([^\s(]+)")
PARAMETERS = re.compile(r"^// (\S+): (\S+) #\((.*)\)\s*$", re.M)


def instances(lines, top, types):
    found = {}
    inside = False
    for line in lines:
        module = MODULE.match(line)
        if module:
            inside = module.group(1) == top
            continue
        if inside and line.startswith("endmodule"):
            break
        instance = INSTANCE.match(line) if inside else None
        if instance and instance.group(1) in types:
            found[instance.group(2).rstrip()] = instance.group(1)
    return found


def main():
    top, ref_path, net_path, parts_path, top_net_path = sys.argv[1:6]
    units = set(sys.argv[6:])
    faults = []

    boxes_text = open(ref_path + ".boxes").read()
    parameters = {name: (unit, re.findall(r"\.(\w+)\(([^()]*)\)", values))
                  for name, unit, values in PARAMETERS.findall(boxes_text)}
    boxes = {}
    for name in re.findall(r"^module (\S+?)\s*\(", boxes_text, re.M):
        unit, values = parameters.get(name, (name, []))
        if unit in units:
            boxes[name] = (unit, values)

    with open(ref_path) as handle:
        ref_instances = instances(handle, top, set(boxes))
    with open(net_path) as handle:
        net_lines = handle.readlines()
    modules = {MODULE.match(line).group(1) for line in net_lines if MODULE.match(line)}
    net_instances = instances(net_lines, top, modules - {top})

    renames = {}
    parts = {}
    for instance, box in sorted(ref_instances.items()):
        module = net_instances.get(instance)
        if module is None:
            faults.append(f"unit instance {instance} ({box}) is not a module instance of the netlist")
            continue
        if renames.get(module, box) != box:
            faults.append(f"netlist module {module} stands for two boxes, {renames[module]} and {box}")
        renames[module] = box
        parts[box] = module
    for unit in sorted(units):
        if not any(box_unit == unit for box_unit, _ in boxes.values()):
            faults.append(f"unit {unit} has no box in the top reference")
    for box in boxes:
        if box not in ref_instances.values():
            faults.append(f"box {box} has no instance in the top reference")
    for instance, module in net_instances.items():
        named_as_unit = any(module == unit or module.startswith((unit + "__", unit + "$"))
                            for unit in units)
        if named_as_unit and instance not in ref_instances:
            faults.append(f"netlist instance {instance} of module {module} is no unit of the reference")
    for fault in faults:
        print(fault)
    if faults:
        return 1

    with open(parts_path, "w") as handle:
        for box, module in sorted(parts.items()):
            unit, values = boxes[box]
            words = [box, module, unit] + [f"{key}={value}" for key, value in values]
            handle.write(" ".join(words) + "\n")

    with open(top_net_path, "w") as handle:
        skip = False
        inside = False
        for line in net_lines:
            module = MODULE.match(line)
            if module:
                skip = module.group(1) in renames
                inside = module.group(1) == top
            if not skip:
                instance = INSTANCE.match(line) if inside else None
                if instance and instance.group(1) in renames:
                    line = line.replace(instance.group(1), renames[instance.group(1)], 1)
                handle.write(line)
            if line.startswith("endmodule"):
                skip = False
                inside = False
    return 0


if __name__ == "__main__":
    sys.exit(main())
