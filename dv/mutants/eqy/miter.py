#!/usr/bin/env python3
# Usage: miter.py <id>.miter <folder holding gold/ and gate/>
# Writes <id>_miter.sv and <id>.sby into the folder.

import json
import os
import re
import subprocess
import sys

RESET_FLOPS = {"$adff", "$adffe", "$aldff", "$aldffe", "$dffsr", "$dffsre"}
FLOPS = RESET_FLOPS | {"$dff", "$dffe", "$sdff", "$sdffe", "$sdffce"}


def read_config(path):
    config = {"differs": []}
    with open(path) as handle:
        for raw in handle:
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            key, _, value = line.partition(" ")
            value = value.strip()
            if key == "files":
                config["files"] = value.split()
            elif key == "differs":
                name, _, condition = value.partition(" ")
                config["differs"].append((name, condition.strip()))
            elif key in ("top", "clock", "reset", "depth", "engine", "prepare"):
                config[key] = value
            else:
                sys.exit(f"unknown key {key} in {path}")
    for key in ("top", "files", "clock", "reset"):
        if key not in config:
            sys.exit(f"{path} has no {key}")
    return config


def elaborate(config, work):
    files = " ".join(f"gold/{name}" for name in config["files"])
    script = (
        f"read_slang -I gold/rtl/include --top {config['top']} {files}; "
        f"hierarchy -top {config['top']}; proc; flatten; memory_collect; opt_clean; "
        "write_json design_list.json"
    )
    subprocess.run(["yosys", "-q", "-l", "design_list.log", "-p", script], cwd=work, check=True)
    with open(os.path.join(work, "design_list.json")) as handle:
        return json.load(handle)["modules"][config["top"]]


def state_names(module):
    # public name of every flop output bit, shortest name first
    names_of_bit = {}
    for name in sorted(module["netnames"], key=lambda n: (n.count("."), len(n), n)):
        net = module["netnames"][name]
        if net["hide_name"] or name.startswith("$"):
            continue
        for bit in net["bits"]:
            if isinstance(bit, int):
                names_of_bit.setdefault(bit, name)
    registers = {}
    memories = []
    for cell in module["cells"].values():
        kind = cell["type"]
        if kind in FLOPS:
            for bit in cell["connections"]["Q"]:
                if isinstance(bit, int) and bit in names_of_bit:
                    name = names_of_bit[bit]
                    reset = kind in RESET_FLOPS
                    registers[name] = registers.get(name, True) and reset
        elif kind == "$mem_v2":
            memid = cell["parameters"]["MEMID"].lstrip("\\")
            size = int(cell["parameters"]["SIZE"], 2)
            offset = int(cell["parameters"]["OFFSET"], 2)
            memories.append((memid, offset, size))
    return registers, sorted(memories)


def port_width(port):
    return len(port["bits"])


def declaration(direction, width, name):
    return f"{direction} [{width - 1}:0] {name}" if width > 1 else f"{direction} {name}"


def write_miter(config, module, registers, memories, identifier, path):
    top = config["top"]
    wrapper = f"{top}_{identifier}_miter"
    ports = module["ports"]
    inputs = [name for name in ports if ports[name]["direction"] == "input"]
    outputs = [name for name in ports if ports[name]["direction"] == "output"]
    differs = dict(config["differs"])
    for name in differs:
        if name not in registers:
            sys.exit(f"{name} is no register of {top}")
    clock = config["clock"]
    reset = config["reset"]

    lines = [f"module {wrapper} ("]
    lines.append(",\n".join(f"    {declaration('input', port_width(ports[p]), p)}" for p in inputs))
    lines.append(");")
    lines.append("")
    lines.append("  // reset in the first step, free after it")
    lines.append("  reg first_cycle = 1'b1;")
    lines.append("  reg after_reset = 1'b1;")
    lines.append(f"  always @(posedge {clock}) begin")
    lines.append("    first_cycle <= 1'b0;")
    lines.append(f"    after_reset <= !{reset};")
    lines.append("  end")
    lines.append("")
    for side in ("gold", "gate"):
        for name in outputs:
            lines.append(f"  wire {'[' + str(port_width(ports[name]) - 1) + ':0] ' if port_width(ports[name]) > 1 else ''}{side}_{name};")
    lines.append("")
    for side, module_name in (("gold", top), ("gate", f"{top}_gate")):
        lines.append(f"  {module_name} {side} (")
        connections = [f"      .{p}({p})" for p in inputs] + [f"      .{p}({side}_{p})" for p in outputs]
        lines.append(",\n".join(connections))
        lines.append("  );")
        lines.append("")

    lines.append("  // equal contents of storage without reset")
    lines.append("  always @(*) begin")
    lines.append("    if (first_cycle) begin")
    lines.append(f"      assume (!{reset});")
    for name, has_reset in sorted(registers.items()):
        if not has_reset:
            lines.append(f"      assume (gold.{name} == gate.{name});")
    for memid, offset, size in memories:
        for row in range(offset, offset + size):
            lines.append(f"      assume (gold.{memid}[{row}] == gate.{memid}[{row}]);")
    lines.append("    end")
    lines.append("  end")
    lines.append("")

    lines.append("  // every output in every step")
    lines.append("  always @(*) begin")
    for name in outputs:
        lines.append(f"    assert (gold_{name} == gate_{name});")
    lines.append("  end")
    lines.append("")

    # The induction step starts from any state that meets these, so every register is named.
    # The mutated register may differ only under the condition of its .miter file.
    lines.append("  // induction strengthening, every register and memory row")
    lines.append("  always @(*) begin")
    for name in sorted(registers):
        if name in differs:
            lines.append(f"    assert (({differs[name]}) || (gold.{name} == gate.{name}));")
        else:
            lines.append(f"    assert (gold.{name} == gate.{name});")
    for memid, offset, size in memories:
        for row in range(offset, offset + size):
            lines.append(f"    assert (gold.{memid}[{row}] == gate.{memid}[{row}]);")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return wrapper


def write_sby(config, wrapper, identifier, mutated, path):
    gold_files = " ".join(f"gold/{name}" for name in config["files"])
    # small designs go to the solver bit by bit, large memories stay arrays
    prepare = config.get("prepare", "memory_map; opt -full; techmap; opt -fast")
    with open(path, "w") as handle:
        handle.write(
            "[options]\nmode prove\n"
            f"depth {config.get('depth', '3')}\n\n"
            f"[engines]\nsmtbmc {config.get('engine', 'bitwuzla')}\n\n"
            "[script]\n"
            f"read_slang -I gold/rtl/include --top {wrapper} {identifier}_miter.sv {gold_files} gate/{mutated}\n"
            f"prep -top {wrapper}\n"
            + "\n".join(command.strip() for command in prepare.split(";")) + "\n\n"
            f"[files]\n{identifier}_miter.sv\ngold\ngate\n"
        )


def main():
    config_path, work = sys.argv[1], sys.argv[2]
    identifier = re.sub(r"\.miter$", "", os.path.basename(config_path))
    config = read_config(config_path)
    mutated = config["files"][0]
    module = elaborate(config, work)
    registers, memories = state_names(module)
    wrapper = write_miter(config, module, registers, memories, identifier,
                          os.path.join(work, f"{identifier}_miter.sv"))
    write_sby(config, wrapper, identifier, mutated, os.path.join(work, f"{identifier}.sby"))
    print(f"{len(registers)} registers, {sum(size for _, _, size in memories)} memory rows")


if __name__ == "__main__":
    main()
