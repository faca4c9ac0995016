#!/usr/bin/env python3
"""Reset testbench of a unit netlist, written from the netlist's own port list."""

import argparse
import pathlib
import re
import sys

# Half periods in ns
CLOCKS = {"clk": 1.111, "tck": 10.0}
RESET_CYCLES = 2
IDLE_CYCLES = 8


def qualified_outputs(top):
    """Outputs of top that only need to be known while their valid output is 1.

    A valid output of "-" marks a data output whose valid is kept outside the
    unit, so the reset check does not look at it.
    """
    table = pathlib.Path(__file__).with_name("unknown_outputs.tsv")
    rows = [line.split("\t") for line in table.read_text().splitlines() if line and not line.startswith("#")]
    return {row[1]: row[2] for row in rows if row[0] == top}


def is_reset(name):
    return name.endswith("rst_n") or name == "por_n"


def read_ports(netlist, top):
    text = open(netlist).read()
    module = re.search(rf"^\s*module\s+{re.escape(top)}\b(.*?)^\s*endmodule", text, re.S | re.M)
    if module is None:
        sys.exit(f"gate_tb: module {top} not found in {netlist}")
    ports = re.findall(r"^\s*(input|output|inout)\s+(?:wire\s+)?(\[\d+:\d+\])?\s*(\w+)\s*;", module.group(1), re.M)
    if not ports:
        sys.exit(f"gate_tb: no ports found in {top}")
    return ports


def testbench(unit, top, ports):
    inouts = [name for direction, _, name in ports if direction == "inout"]
    if inouts:
        sys.exit(f"gate_tb: inout ports are not driven: {' '.join(inouts)}")
    inputs = [(width, name) for direction, width, name in ports if direction == "input"]
    outputs = [(width, name) for direction, width, name in ports if direction == "output"]
    clocks = [name for _, name in inputs if name in CLOCKS]
    resets = [name for _, name in inputs if is_reset(name)]
    if not clocks or not resets:
        sys.exit(f"gate_tb: {top} needs a clock ({' or '.join(CLOCKS)}) and a reset")

    # Reset and idle cycles are counted on the slowest clock
    slow = max(clocks, key=CLOCKS.get)
    lines = ["`timescale 1ns / 1ps", "", "module tb_gate;", ""]
    lines += [" ".join(filter(None, ["  reg", width, name])) + ";" for width, name in inputs]
    lines += [" ".join(filter(None, ["  wire", width, name])) + ";" for width, name in outputs]
    lines += ["  integer errors;", "  integer cycle;", ""]
    connections = ",\n".join(f"      .{name}({name})" for _, _, name in ports)
    lines += [f"  {top} dut (", connections, "  );", ""]
    for clock in clocks:
        lines += ["  initial begin", f"    {clock} = 1'b0;", f"    forever #{CLOCKS[clock]} {clock} = ~{clock};", "  end", ""]

    qualified = qualified_outputs(top)
    output_names = {name for _, name in outputs}
    for name, valid in qualified.items():
        if name not in output_names or (valid != "-" and valid not in output_names):
            sys.exit(f"gate_tb: {name} or {valid} of unknown_outputs.tsv is not an output of {top}")
    lines += ["  task check_outputs;", "    begin"]
    unchecked = [name for name, valid in qualified.items() if valid == "-"]
    for _, name in outputs:
        if name in unchecked:
            continue
        condition = f"^{name} === 1'bx" + (f" && {qualified[name]} !== 1'b0" if name in qualified else "")
        lines += [f"      if ({condition}) begin",
                  f'        $display("FAIL cycle %0d: {name} is %b", cycle, {name});',
                  "        errors = errors + 1;", "      end"]
    lines += ["    end", "  endtask", ""]

    # Every flop starts at X, every input at 0 with the resets asserted
    lines += ["  initial begin", "    errors = 0;", "    cycle = 0;"]
    lines += [f"    {name} = 0;" for _, name in inputs if name not in clocks]
    # A strap or other input can be set from the command line, for example +fuse_autoload=1
    lines += [f'    if ($value$plusargs("{name}=%h", {name})) $display("{name} = %h", {name});'
              for _, name in inputs if name not in clocks and name not in resets]
    lines += [f"    repeat ({RESET_CYCLES}) begin", f"      @(posedge {slow});", "      cycle = cycle + 1;", "    end",
              "    #0.5;", "    check_outputs;"]
    lines += [f"    {name} = 1'b1;" for name in resets]
    lines += [f"    repeat ({IDLE_CYCLES}) begin", f"      @(posedge {slow});", "      cycle = cycle + 1;",
              "      #0.5;", "      check_outputs;", "    end"]
    lines += ["    if (errors == 0)",
              f'      $display("PASS gate_{unit}: {len(outputs) - len(qualified)} outputs known and '
              f'{len(qualified) - len(unchecked)} with a low valid output after {RESET_CYCLES} reset cycles '
              f'and {IDLE_CYCLES} idle cycles of {slow}, {len(unchecked)} data outputs not checked");',
              "    else",
              f'      $display("FAIL gate_{unit}: %0d unknown outputs", errors);',
              "    $finish;", "  end", "", "endmodule"]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("top")
    parser.add_argument("netlist")
    args = parser.parse_args()
    sys.stdout.write(testbench(args.unit, args.top, read_ports(args.netlist, args.top)))


if __name__ == "__main__":
    main()
