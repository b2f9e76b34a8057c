#!/usr/bin/env python3
import re
import sys

DECLARATION = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")
CLOCK = "clk"
RESET = "rst_n"
RESET_CLOCKS = 16
CHECK_CLOCKS = 256


# Reads the port declarations of the named module of a netlist. Split ports keep
# their escaped names, so every bit is listed as it appears.
def ports(path, top):
    module = None
    found = []
    with open(path) as netlist:
        for line in netlist:
            if module is None:
                match = re.match(r"^module\s+(\w+)", line)
                module = match.group(1) if match and match.group(1) == top else None
                continue
            if line.startswith("endmodule"):
                break
            match = DECLARATION.match(line)
            if match:
                direction, high, low, name = match.groups()
                width = abs(int(high) - int(low)) + 1 if high is not None else 1
                found.append((direction, name, width))
    if module is None or not found:
        raise SystemExit(f"{path}: no module {top} with ports")
    return module, found


def bench(module, found, data):
    names = [name for _, name, _ in found]
    if CLOCK not in names or RESET not in names:
        raise SystemExit(f"{module}: no {CLOCK} or {RESET} port")
    inputs = [(name, width) for direction, name, width in found if direction == "input" and name not in (CLOCK, RESET)]
    outputs = [(name, width) for direction, name, width in found if direction == "output"]

    # One flag per port, so that a bus split into bits is reported once
    groups = sorted({base(name) for name, _ in outputs})
    missing = [name for name in data if name not in groups]
    if missing:
        raise SystemExit(f"{module}: no output named {', '.join(missing)}")

    lines = ["`timescale 1ns / 1ps", "", "module svr_gate_reset_tb;", "",
             f"  reg {CLOCK} = 1'b0;", f"  reg {RESET} = 1'b0;"]
    for index, (name, width) in enumerate(inputs):
        lines.append(f"  reg [{width - 1}:0] in_{index} = {width}'d0;")
    for index, (name, width) in enumerate(outputs):
        lines.append(f"  wire [{width - 1}:0] out_{index};")
    lines += [f"  reg [{len(groups) - 1}:0] seen = 0;", "  integer checked = 0;", "",
              f"  always #5.091 {CLOCK} = !{CLOCK};", ""]
    connections = [f".{CLOCK}({CLOCK})", f".{RESET}({RESET})"]
    connections += [f".{name} (in_{index})" for index, (name, _) in enumerate(inputs)]
    connections += [f".{name} (out_{index})" for index, (name, _) in enumerate(outputs)]
    lines.append(f"  {module} u_dut (")
    lines.append(",\n".join(f"      {connection}" for connection in connections))
    lines += ["  );", "", "  task check_outputs;", "    begin"]
    for index, (name, _) in enumerate(outputs):
        group = groups.index(base(name))
        lines.append(f"      if (^out_{index} === 1'bx && !seen[{group}]) begin")
        lines.append(f"        seen[{group}] = 1'b1;")
        kind = "data output" if base(name) in data else "output"
        lines.append(f"        $display(\"unknown {kind} {base(name)} from %0t\", $time);")
        lines.append("      end")
    control = [groups.index(name) for name in groups if name not in data]
    failed = " || ".join(f"seen[{index}]" for index in control) or "1'b0"
    lines += ["      checked = checked + 1;", "    end", "  endtask", "",
              "  initial begin",
              f"    repeat (2) @(negedge {CLOCK});",
              f"    repeat ({RESET_CLOCKS - 2}) begin",
              "      check_outputs;",
              f"      @(negedge {CLOCK});",
              "    end",
              f"    {RESET} = 1'b1;",
              f"    repeat ({CHECK_CLOCKS}) begin",
              f"      @(negedge {CLOCK});",
              "      check_outputs;",
              "    end",
              f"    if ({failed}) $display(\"FAIL an output other than the data outputs is unknown\");",
              f"    else $display(\"PASS {len(groups) - len(data)} outputs known in %0d checked clocks\", checked);",
              "    $finish;",
              "  end", "", "endmodule", ""]
    return "\n".join(lines)


def base(name):
    return re.sub(r"\[\d+\]$", "", name.lstrip("\\"))


# netlist, bench, top module, then the data outputs, which may stay unknown while
# their valid is low
def main():
    module, found = ports(sys.argv[1], sys.argv[3])
    with open(sys.argv[2], "w") as out:
        out.write(bench(module, found, sys.argv[4:]))


if __name__ == "__main__":
    main()
