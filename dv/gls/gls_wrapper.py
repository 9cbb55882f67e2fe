#!/usr/bin/env python3
# =============================================================================
# gls_wrapper.py
# Netlist simulation top with an RTL shadow
# =============================================================================
"""Write the sources of a netlist simulation of one variant or of the LSU.

The testbench instantiates mws_top_<variant> and reads the event trace inside
its core. A netlist has no trace, so the block seen by the testbench becomes a
wrapper: the netlist drives every output port, and an RTL copy of the block,
fed the same inputs, supplies the trace and a reference for each output.

The testbench of Malvasia-LSU (--block lsu) reads no trace, so its wrapper
holds the netlist, the RTL copy and the output checks only. Its RTL file list
is written without the top source, whose module name the wrapper takes.
"""

import argparse
import os
import re
import sys

# Outputs that must be known from the end of reset on
CONTROL_PATTERN = re.compile(r"(_valid|_ready|^irq|_pready|_pslverr)$")
LSU_CONTROL_PATTERN = re.compile(r"(valid|ready|^irq|^idle|_pslverr)$")

LSU_TOP = "mws_lsu_top"
LSU_SOURCE = "rtl/lsu/top/mws_lsu_top.sv"
LSU_FILE_LIST = "rtl/mws_lsu.f"

TRACE_SIZES = {"a": (1, 4), "b": (2, 8)}


def read_ports(netlist, top):
    """Port names, directions and widths of the netlist's top module."""
    ports = []
    inside = False
    with open(netlist, encoding="utf-8") as handle:
        for line in handle:
            if not inside:
                if re.match(rf"\s*module\s+{top}\b", line):
                    inside = True
                continue
            match = re.match(r"\s*(input|output)\s*(\[(\d+):(\d+)\])?\s*([A-Za-z_][\w$]*)\s*;", line)
            if match:
                high = int(match.group(3)) if match.group(2) else 0
                low = int(match.group(4)) if match.group(2) else 0
                ports.append((match.group(1), match.group(5), abs(high - low) + 1))
                continue
            if re.match(r"\s*(wire|assign|endmodule)\b", line) or re.match(r"\s*\w+\s+\\?\S+\s*\(", line):
                break
    if not ports:
        sys.exit(f"{netlist}: no port declarations of module {top}")
    return ports


def rtl_ports(source, top):
    """Port names and directions of the RTL top module."""
    ports = []
    inside = False
    with open(source, encoding="utf-8") as handle:
        for line in handle:
            if not inside:
                inside = re.match(rf"\s*module\s+{top}\b", line) is not None
                continue
            match = re.match(r"\s*(input|output)\s+logic\b\s*(?:\[[^\]]*\]\s*)*([A-Za-z_]\w*)\s*,?\s*$", line)
            if match:
                ports.append((match.group(1), match.group(2)))
            elif re.match(r"\s*\);", line):
                break
    if not ports:
        sys.exit(f"{source}: no port declarations of module {top}")
    return ports


def check_ports(netlist_ports, reference_ports):
    """The netlist must have exactly the ports of the RTL, each in its direction."""
    netlist = {name: direction for direction, name, _ in netlist_ports}
    reference = {name: direction for direction, name in reference_ports}
    missing = sorted(set(reference) - set(netlist))
    extra = sorted(set(netlist) - set(reference))
    turned = sorted(name for name in set(netlist) & set(reference) if netlist[name] != reference[name])
    if missing or extra or turned:
        sys.exit(f"netlist ports differ from the RTL: missing {missing}, extra {extra}, "
                 f"direction {turned}")


def copy_netlist(source, target, top):
    """Copy the netlist with every module it defines renamed to NAME_netlist.

    Kept units carry the names of their RTL modules, and the RTL shadow is
    compiled beside them, so a shared name would put netlist units into the
    shadow (or RTL units into the netlist).
    """
    with open(source, encoding="utf-8") as handle:
        lines = handle.readlines()

    name_pattern = r"(\\\S+|[A-Za-z_][\w$]*)"
    definition = re.compile(rf"^(\s*module\s+){name_pattern}")
    names = {match.group(2) for match in map(definition.match, lines) if match}
    if top not in names:
        sys.exit(f"{source}: no module {top}")

    def renamed(name):
        return f"{name}_netlist"

    instance = re.compile(rf"^(\s*){name_pattern}(?=\s|#|\()")
    definitions = 0
    instances = 0
    with open(target, "w", encoding="utf-8") as writer:
        for line in lines:
            match = definition.match(line)
            if match:
                line = match.group(1) + renamed(match.group(2)) + line[match.end():]
                definitions += 1
            else:
                match = instance.match(line)
                if match and match.group(2) in names:
                    line = match.group(1) + renamed(match.group(2)) + line[match.end():]
                    instances += 1
            writer.write(line)
    if definitions != len(names):
        sys.exit(f"{source}: module names defined more than once")
    if len(names) > 1 and instances < len(names) - 1:
        sys.exit(f"{source}: {len(names) - 1} modules below the top but {instances} instances renamed")
    return len(names), instances


def copy_renamed(source, target, old, new):
    """Copy a source file with its module renamed."""
    pattern = re.compile(rf"^(\s*module\s+){old}\b")
    count = 0
    with open(source, encoding="utf-8") as reader, open(target, "w", encoding="utf-8") as writer:
        for line in reader:
            if pattern.match(line):
                line = pattern.sub(rf"\g<1>{new}", line)
                count += 1
            writer.write(line)
    if count != 1:
        sys.exit(f"{source}: expected one module {old}, found {count}")


def trace_fields(interface):
    """Signals of the trace interface's source modport."""
    with open(interface, encoding="utf-8") as handle:
        text = handle.read()
    match = re.search(r"modport\s+source\s*\((.*?)\);", text, re.S)
    if not match:
        sys.exit(f"{interface}: no source modport")
    fields = re.findall(r"[A-Za-z_]\w*", match.group(1).replace("output", " "))
    if not fields:
        sys.exit(f"{interface}: empty source modport")
    return fields


def declaration(width):
    return f"[{width - 1}:0] " if width > 1 else ""


def lsu_file_list(root, target):
    """The RTL file list of the LSU without its top source."""
    kept, dropped = [], 0
    with open(os.path.join(root, LSU_FILE_LIST), encoding="utf-8") as handle:
        for line in handle:
            if line.split("//")[0].strip() == LSU_SOURCE:
                dropped += 1
                continue
            kept.append(line)
    if dropped != 1:
        sys.exit(f"{LSU_FILE_LIST}: expected {LSU_SOURCE} once, found it {dropped} times")
    with open(target, "w", encoding="utf-8") as handle:
        handle.writelines(kept)


def wrapper_text(top, ports, fields, expected_controls, pattern, trace_sizes):
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    controls = [name for name, _ in outputs if pattern.search(name)]
    if not controls or sorted(controls) != sorted(expected_controls):
        sys.exit(f"control outputs {controls} differ from those of the RTL {expected_controls}")

    lines = []
    add = lines.append
    add("// Generated by dv/gls/gls_wrapper.py, do not edit")
    add(f"module {top} ({', '.join(name for _, name, _ in ports)});")
    for direction, name, width in ports:
        add(f"  {direction} {declaration(width)}{name};")
    add("")

    add("  // Netlist under test")
    add(f"  {top}_netlist u_netlist (")
    add(",\n".join(f"      .{name}({name})" for _, name, _ in ports))
    add("  );")
    add("")

    add("  // RTL shadow")
    for name, width in outputs:
        add(f"  wire {declaration(width)}rtl_{name};")
    add(f"  {top}_rtl u_shadow (")
    connections = []
    for direction, name, _ in ports:
        connections.append(f"      .{name}({'rtl_' if direction == 'output' else ''}{name})")
    add(",\n".join(connections))
    add("  );")
    add("")

    if trace_sizes:
        num_sched, num_banks = trace_sizes
        add("  // Trace, from the shadow")
        add("  if (1) begin : u_core")
        add(f"    mws_trace_if #(.NUM_SCHED({num_sched}), .NUM_BANKS({num_banks})) trace (")
        add("        .clk  (clk),")
        add("        .rst_n(rst_n)")
        add("    );")
        for field in fields:
            add(f"    assign trace.{field} = u_shadow.u_core.trace.{field};")
        add("  end")
        add("")

    add("  // Output comparison and control outputs")
    add(f"  mws_gls_monitor #(.CONTROLS({len(controls)})) u_monitor (")
    add("      .clk  (clk),")
    add("      .rst_n(rst_n)")
    add("  );")
    add("")
    for name, width in outputs:
        control = 1 if name in controls else 0
        add(f"  mws_gls_compare #(.WIDTH({width}), .CONTROL({control}), .NAME(\"{name}\")) u_compare_{name} (")
        add("      .clk           (clk),")
        add("      .compare_enable(u_monitor.compare_enable),")
        add("      .control_enable(u_monitor.control_enable),")
        add("      .reset_exit    (u_monitor.reset_exit),")
        add(f"      .gate          ({name}),")
        add(f"      .reference     (rtl_{name})")
        add("  );")
    add("")
    add("  initial begin")
    add(f"    $display(\"GLS ports compared: {len(outputs)}, control outputs: {len(controls)} ({' '.join(controls)})\");")
    add("  end")
    add("")
    add("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", choices=["ws", "lsu"], default="ws")
    parser.add_argument("--variant", choices=sorted(TRACE_SIZES))
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--root", default=".")
    args = parser.parse_args()
    if args.block == "ws" and not args.variant:
        parser.error("--variant is needed for Malvasia-WS")

    os.makedirs(args.out, exist_ok=True)
    if args.block == "lsu":
        top = LSU_TOP
        rtl_source = os.path.join(args.root, LSU_SOURCE)
        pattern = LSU_CONTROL_PATTERN
        trace_sizes = None
        fields = []
        lsu_file_list(args.root, os.path.join(args.out, "mws_lsu_rtl.f"))
    else:
        top = f"mws_top_{args.variant}"
        rtl_source = os.path.join(args.root, f"rtl/top/{top}.sv")
        pattern = CONTROL_PATTERN
        trace_sizes = TRACE_SIZES[args.variant]
        fields = trace_fields(os.path.join(args.root, "rtl/if/mws_trace_if.sv"))
    ports = read_ports(args.netlist, top)
    reference_ports = rtl_ports(rtl_source, top)
    check_ports(ports, reference_ports)
    expected_controls = [name for direction, name in reference_ports
                         if direction == "output" and pattern.search(name)]

    modules, instances = copy_netlist(args.netlist, os.path.join(args.out, f"{top}_netlist.v"), top)
    copy_renamed(rtl_source, os.path.join(args.out, f"{top}_rtl.sv"), top, f"{top}_rtl")
    with open(os.path.join(args.out, f"{top}_gls.sv"), "w", encoding="utf-8") as handle:
        handle.write(wrapper_text(top, ports, fields, expected_controls, pattern, trace_sizes))
    print(f"{top}: {len(ports)} ports, {len(expected_controls)} control outputs, "
          f"{modules} netlist modules ({instances} instances below the top), {len(fields)} trace fields")


if __name__ == "__main__":
    main()
