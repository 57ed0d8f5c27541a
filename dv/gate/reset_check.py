"""Gate-level reset check: a netlist simulated in Icarus from X leaves reset
with every control output known.

usage: reset_check.py NETLIST TOP OUT_DIR
"""

import os
import re
import subprocess
import sys

RESET_CYCLES = 8
AFTER_CYCLES = 16
HALF_PERIOD_NS = 5

# Outputs checked as control: ports named as handshakes, enables, counts or
# state, and every other one-bit port unless a valid travels with it (a port
# named after its own prefix, as out_valid for out_conform). A payload with a
# valid of its own name beside it (intr_wr_req with intr_wr_req_valid) is data
# whatever its name says.
CONTROL_NAME = re.compile(r"(valid|ready|_en$|_enable|_req|_ack|_done|_irq|_count|_last|_state|_busy|_stop)")


def is_control(name, width, outputs):
    if f"{name}_valid" in outputs:
        return False
    if CONTROL_NAME.search(name):
        return True
    if width != 1:
        return False
    prefix = name.rsplit("_", 1)[0]
    return f"{prefix}_valid" not in outputs


def top_ports(netlist, top):
    """Port names, directions and widths of module top in a flat netlist."""
    text = open(netlist).read()
    start = re.search(r"^\s*module\s+\\?" + re.escape(top) + r"\s*\(", text, re.M)
    if start is None:
        sys.exit(f"module {top} not found in {netlist}")
    body = text[start.end():text.index("endmodule", start.end())]
    ports = []
    for match in re.finditer(r"^\s*(input|output)\s+(?:wire\s+)?(\[(\d+):(\d+)\]\s*)?\\?(\S+?)\s*;",
                             body, re.M):
        width = abs(int(match.group(3)) - int(match.group(4))) + 1 if match.group(2) else 1
        ports.append((match.group(1), match.group(5), width))
    return ports


def write_testbench(path, top, ports):
    lines = ["`timescale 1ns/10ps", "module okn_gate_reset_tb;", ""]
    lines.append("  // PORTS")
    for direction, name, width in ports:
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"  {kind} [{width - 1}:0] {name};")
    lines.append("")
    lines.append("  // DESIGN")
    connections = [f"      .{name}({name})" for _, name, _ in ports]
    lines.append(f"  {top} u_dut (")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")
    lines.append("  // CLOCK")
    lines.append(f"  always #{HALF_PERIOD_NS} clk = ~clk;")
    lines.append("")

    outputs = {name for direction, name, _ in ports if direction == "output"}
    controls = [(name, width) for direction, name, width in ports
                if direction == "output" and is_control(name, width, outputs)]
    data = [(name, width) for direction, name, width in ports
            if direction == "output" and (name, width) not in controls]

    lines.append("  // CHECKS")
    lines.append("  integer unknown_control;")
    lines.append("  integer unknown_data;")
    lines.append("  task automatic check_outputs(input integer cycle, input integer final_cycle);")
    lines.append("    begin")
    lines.append("      unknown_control = 0;")
    lines.append("      unknown_data = 0;")
    for name, width in controls:
        lines.append(f"      if (^{name} === 1'bx) begin")
        lines.append("        unknown_control = unknown_control + 1;")
        lines.append(f"        $display(\"cycle %0d unknown control output {name} = %b\", cycle, {name});")
        lines.append("      end")
    for name, width in data:
        lines.append(f"      if (final_cycle && ^{name} === 1'bx) begin")
        lines.append("        unknown_data = unknown_data + 1;")
        lines.append(f"        $display(\"cycle %0d unknown data output {name}\", cycle);")
        lines.append("      end")
    lines.append("    end")
    lines.append("  endtask")
    lines.append("")

    lines.append("  // STIMULUS")
    lines.append("  // Inputs are idle and known, every flop starts unknown.")
    lines.append("  integer cycle;")
    lines.append("  integer failures;")
    lines.append("  initial begin")
    lines.append("    failures = 0;")
    for direction, name, width in ports:
        if direction == "input":
            lines.append(f"    {name} = '0;")
    lines.append(f"    repeat ({RESET_CYCLES}) @(posedge clk);")
    lines.append("    @(negedge clk);")
    lines.append("    check_outputs(0, 0);")
    lines.append("    if (unknown_control != 0) begin")
    lines.append("      failures = failures + 1;")
    lines.append("    end")
    lines.append("    rst_n = 1'b1;")
    lines.append(f"    for (cycle = 1; cycle <= {AFTER_CYCLES}; cycle = cycle + 1) begin")
    lines.append("      @(negedge clk);")
    lines.append(f"      check_outputs(cycle, cycle == {AFTER_CYCLES});")
    lines.append("      if (unknown_control != 0) begin")
    lines.append("        failures = failures + 1;")
    lines.append("      end")
    lines.append("    end")
    lines.append(f"    $display(\"control outputs {len(controls)}, data outputs {len(data)}, "
                 "data outputs unknown at the end %0d\", unknown_data);")
    lines.append("    if (failures == 0) begin")
    lines.append(f"      $display(\"TEST PASS gate_reset_{top}\");")
    lines.append("    end else begin")
    lines.append(f"      $display(\"TEST FAIL gate_reset_{top}: control outputs unknown in %0d cycles\",")
    lines.append("               failures);")
    lines.append("    end")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("")
    lines.append("  // WATCHDOG")
    lines.append("  initial begin")
    watchdog = (RESET_CYCLES + AFTER_CYCLES + 16) * 2 * HALF_PERIOD_NS
    lines.append(f"    #{watchdog};")
    lines.append(f"    $display(\"TEST FAIL gate_reset_{top}: watchdog\");")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    with open(path, "w") as tb:
        tb.write("\n".join(lines) + "\n")


def main():
    if len(sys.argv) != 4:
        sys.exit(__doc__)
    netlist, top, out_dir = sys.argv[1:]
    os.makedirs(out_dir, exist_ok=True)
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    cells = os.path.join(os.environ["FLOW_HOME"], "platforms/asap7/verilog/stdcell")

    ports = top_ports(netlist, top)
    names = {name for _, name, _ in ports}
    if "clk" not in names or "rst_n" not in names:
        sys.exit(f"TEST FAIL gate_reset_{top}: no clk or rst_n port")
    testbench = os.path.join(out_dir, f"gate_reset_{top}_tb.v")
    write_testbench(testbench, top, ports)

    sources = sorted(os.path.join(cells, f) for f in os.listdir(cells) if "RVT" in f)
    sources.append(os.path.join(cells, "empty.v"))
    models = os.path.join(root, "syn/models")
    sources += sorted(os.path.join(models, f) for f in os.listdir(models) if f.endswith(".sv"))
    binary = os.path.join(out_dir, f"gate_reset_{top}.vvp")
    compile_cmd = ["iverilog", "-g2012", "-o", binary, "-s", "okn_gate_reset_tb",
                   testbench, netlist] + sources
    result = subprocess.run(compile_cmd, capture_output=True, text=True)
    if result.returncode != 0:
        for line in (result.stdout + result.stderr).splitlines():
            if "warning" not in line:
                print(line)
        print(f"TEST FAIL gate_reset_{top}: netlist did not compile")
        sys.exit(1)
    result = subprocess.run(["vvp", "-n", binary], capture_output=True, text=True)
    log = os.path.join(out_dir, f"gate_reset_{top}.log")
    with open(log, "w") as out:
        out.write(result.stdout + result.stderr)
    tail = [line for line in result.stdout.splitlines() if line.startswith("TEST ")]
    unknown = [line for line in result.stdout.splitlines() if "unknown" in line]
    for line in unknown[:20]:
        print(line)
    if not tail:
        print(f"TEST FAIL gate_reset_{top}: simulation ended without a result (see {log})")
        sys.exit(1)
    print(tail[-1])
    sys.exit(0 if tail[-1].startswith("TEST PASS") else 1)


if __name__ == "__main__":
    main()
