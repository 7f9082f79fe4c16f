#!/usr/bin/env python3
"""Writes the top of a proof from reset around the miter of prove_equiv.sh.

Usage: proof_top.py MITER_JSON

Every input of the miter becomes an input of proof_top, except the clock,
which is the proof's own, and the reset, which is held low in the first cycle.
"""
import json
import sys


def main():
    ports = json.load(open(sys.argv[1]))["modules"]["miter"]["ports"]
    names = [name for name, port in ports.items() if port["direction"] == "input"]
    if "in_clk_i" not in names or "in_rst_ni" not in names:
        sys.exit("the miter has no in_clk_i or in_rst_ni")
    declarations = ["    input clk"]
    connections = []
    for name in names:
        if name == "in_clk_i":
            connections.append("      .\\in_clk_i (clk)")
        elif name == "in_rst_ni":
            declarations.append("    input \\in_rst_ni ")
            connections.append("      .\\in_rst_ni (started && \\in_rst_ni )")
        else:
            width = len(ports[name]["bits"])
            declarations.append("    input [%d:0] \\%s " % (width - 1, name))
            connections.append("      .\\%s (\\%s )" % (name, name))
    print("module proof_top (")
    print(",\n".join(declarations))
    print(");")
    print("  reg started = 1'b0;")
    print("  always @(posedge clk) started <= 1'b1;")
    print("  miter u_miter (")
    print(",\n".join(connections))
    print("  );")
    print("endmodule")


if __name__ == "__main__":
    main()
