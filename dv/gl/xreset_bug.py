#!/usr/bin/env python3
"""Deliberate test bug of the Icarus reset check (make gatesim-xreset-bug): a copy of a netlist
with the asynchronous reset of one flop removed.

Usage: dv/gl/xreset_bug.py NETLIST COPY MODULE_REGEX INSTANCE_REGEX

Reads the gate-level NETLIST (the stock flow's synthesis output with hierarchy kept, plain
Verilog), finds the one cell instance whose name matches INSTANCE_REGEX inside a module whose
name matches MODULE_REGEX (Python syntax, searched in the names without their leading
backslash; the flow names a kept module after its instance path, such as
axl_fe_wr_resp$axl_l2c.gen_port[0].u_fe.u_wr_resp) and that has a RESETN pin (the platform's
DFFASRHQN* flops), ties that pin to 1'b1 (reset never active) and writes the result to COPY.
The source netlist is not changed. Exit status 1 when no instance or more than one matches, or
the match has no RESETN pin: the bug is then not applied and the check that uses it cannot
pass.
"""
import re
import sys

# One module of the netlist: its name and body up to endmodule.
MODULE = re.compile(r"^module\s+(\\\S+|\w+)(.*?)^endmodule", re.M | re.S)
# One cell instance of a netlist written by Yosys: cell type, instance name (escaped or plain),
# its port connections up to the closing ");".
INSTANCE = re.compile(r"^(\s*)(\w+)\s+(\\\S+|\w+)\s*\((.*?)\);", re.M | re.S)
RESETN = re.compile(r"\.RESETN\s*\(([^()]*)\)")


def main():
    if len(sys.argv) != 5:
        print(__doc__.split("\n\n")[1], file=sys.stderr)
        return 2
    src, dst, mod_pattern, pattern = sys.argv[1:]
    wanted_mod = re.compile(mod_pattern)
    wanted = re.compile(pattern)
    with open(src) as f:
        text = f.read()
    hits = []
    for mod in MODULE.finditer(text):
        if wanted_mod.search(mod.group(1).lstrip("\\")):
            hits += [m for m in INSTANCE.finditer(text, mod.start(2), mod.end(2))
                     if wanted.search(m.group(3).lstrip("\\"))]
    if len(hits) != 1:
        print("xreset_bug: %d instances match %r (need exactly one)%s" % (
            len(hits), pattern, "".join("\n  " + m.group(3) for m in hits[:20])),
            file=sys.stderr)
        return 1
    hit = hits[0]
    ports = hit.group(4)
    reset = RESETN.search(ports)
    if reset is None:
        print("xreset_bug: %s (%s) has no RESETN pin" % (hit.group(3), hit.group(2)),
              file=sys.stderr)
        return 1
    new_ports = ports[:reset.start()] + ".RESETN(1'b1)" + ports[reset.end():]
    start, end = hit.span(4)
    with open(dst, "w") as f:
        f.write(text[:start] + new_ports + text[end:])
    print("xreset_bug: %s %s: RESETN(%s) tied to 1'b1 in %s" % (
        hit.group(2), hit.group(3), reset.group(1).strip(), dst))
    return 0


if __name__ == "__main__":
    sys.exit(main())
