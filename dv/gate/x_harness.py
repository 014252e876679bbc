#!/usr/bin/env python3
"""Writes an Icarus testbench that starts a unit netlist from X and checks its outputs."""
import argparse
import re

parser = argparse.ArgumentParser()
parser.add_argument("netlist")
parser.add_argument("top")
parser.add_argument("--qualified", help="outputs that may be X while their qualifiers are low")
parser.add_argument("--reset-cycles", type=int, default=16)
parser.add_argument("--init-cycles", type=int, default=1024)
parser.add_argument("--check-cycles", type=int, default=64)
args = parser.parse_args()

text = open(args.netlist).read()
module = re.search(r"^module\s+%s\s*\(.*?\);(.*?)^endmodule" % re.escape(args.top), text, re.S | re.M)
if not module:
    raise SystemExit(f"x_harness: no module {args.top} in {args.netlist}")
declaration = re.compile(r"^\s*(input|output|inout)\s+(\[\d+:\d+\]\s+)?(\\\S+\s|\w+)\s*;", re.M)
ports = [(kind, (width or "").strip(), name.strip()) for kind, width, name in declaration.findall(module.group(1))]
names = {name.lstrip("\\") for _, _, name in ports}
if "clk" not in names or "rst_n" not in names:
    raise SystemExit(f"x_harness: {args.top} has no clk or rst_n port")


def bit_width(width):
    if not width:
        return 1
    high, low = (int(bound) for bound in width.strip("[]").split(":"))
    return abs(high - low) + 1


def escaped(name):
    return name + " " if name.startswith("\\") else name


# data outputs and the outputs that qualify them, for this unit or every copy of it
base = re.sub(r"_\d+$", "", args.top)
qualifiers = {}
if args.qualified:
    for line in open(args.qualified):
        fields = line.rstrip("\n").split("\t")
        if line.startswith("#") or len(fields) < 4 or fields[0] not in (args.top, base):
            continue
        if fields[1] not in names or any(name not in names for name in fields[2].split(",")):
            raise SystemExit(f"x_harness: {args.top} has no port for the line {line.strip()}")
        qualifiers[fields[1]] = fields[2].split(",")

lines = ["`timescale 1ns/10ps", "module wk_gate_x_tb;", "  reg clk = 1'b0;", "  reg rst_n = 1'b0;"]
connections = [".clk(clk)", ".rst_n(rst_n)"]
outputs = []
signal = {}
for number, (kind, width, name) in enumerate(ports):
    if name in ("clk", "rst_n"):
        continue
    if kind == "input":
        lines.append(f"  reg {width} in_{number} = '0;")
        connections.append(f".{escaped(name)}(in_{number})")
    else:
        lines.append(f"  wire {width} out_{number};")
        connections.append(f".{escaped(name)}(out_{number})")
        outputs.append((number, name.lstrip("\\"), bit_width(width)))
        signal[name.lstrip("\\")] = f"out_{number}"

lines.append(f"  {escaped(args.top)} dut (\n    " + ",\n    ".join(connections) + "\n  );")
widest = max(width for _, _, width in outputs)
lines.append("""
  localparam integer RESET_CYCLES = %d;
  localparam integer INIT_CYCLES = %d;
  localparam integer CHECK_CYCLES = %d;
  localparam integer OUTPUTS = %d;
  integer cycle = 0;
  integer unknown = 0;
  integer undriven = 0;
  integer in_reset[0:OUTPUTS-1];
  integer after_init[0:OUTPUTS-1];
  integer index;

  always #1 clk = ~clk;

  initial
    for (index = 0; index < OUTPUTS; index = index + 1) begin
      in_reset[index] = 0;
      after_init[index] = 0;
    end

  // an undriven bit (z) fails as an unknown one does
  function automatic has_x(input [%d:0] value, input integer width);
    integer bit_index;
    begin
      has_x = 1'b0;
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1)
        if (value[bit_index] === 1'bx || value[bit_index] === 1'bz) has_x = 1'b1;
    end
  endfunction

  task count_undriven(input [%d:0] value, input integer width);
    integer bit_index;
    for (bit_index = 0; bit_index < width; bit_index = bit_index + 1)
      if (value[bit_index] === 1'bz) undriven = undriven + 1;
  endtask

  task check(input integer output_index, input unknown_now);
    if (unknown_now) begin
      if (cycle < RESET_CYCLES) in_reset[output_index] = in_reset[output_index] + 1;
      else after_init[output_index] = after_init[output_index] + 1;
      unknown = unknown + 1;
    end
  endtask

  always @(negedge clk) begin
    // outputs are checked from the second reset edge on, and after initialization
    if ((cycle >= 2 && cycle < RESET_CYCLES) || cycle >= RESET_CYCLES + INIT_CYCLES) begin""" % (
    args.reset_cycles, args.init_cycles, args.check_cycles, len(outputs), widest - 1, widest - 1))
for index, (number, name, width) in enumerate(outputs):
    condition = f"has_x(out_{number}, {width})"
    if name in qualifiers:
        # a qualified output fails only while a qualifier is not known low
        low = " && ".join(f"{signal[qualifier]} === '0" for qualifier in qualifiers[name])
        condition = f"{condition} && !({low})"
    lines.append(f"      check({index}, {condition});")
lines.append("    end")
lines.append("    if (cycle == RESET_CYCLES + INIT_CYCLES + CHECK_CYCLES) begin")
for index, (number, name, width) in enumerate(outputs):
    lines.append(f"      count_undriven(out_{number}, {width});")
    lines.append(f"      if (in_reset[{index}] + after_init[{index}] != 0)")
    lines.append(f'        $display("X: %0s in %0d cycles of reset and %0d after initialization", "{name}",')
    lines.append(f"                 in_reset[{index}], after_init[{index}]);")
lines.append("""      $display("%%0d cycles, %%0d outputs checked, %%0d of them qualified, %%0d unknown samples, %%0d output bits undriven",
               cycle, OUTPUTS, %d, unknown, undriven);
      if (unknown == 0) $display("X CHECK PASSED");
      else $display("X CHECK FAILED");
      $finish;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == RESET_CYCLES - 1) rst_n <= 1'b1;
  end

endmodule""" % len(qualifiers))
print("\n".join(lines))
