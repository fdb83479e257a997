#!/usr/bin/env python3
"""Self-test of the X flop check on a small hand-made netlist with one flop of each class."""

import os
import shutil
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
LIBERTY = ["asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz", "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
           "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz", "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
           "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"]

RTL = """module lg_selftest (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       load,
    input  wire [1:0] data,
    output wire       out_valid,
    output wire [3:0] state
);
    reg [1:0] count_reg;
    reg       held_reg;
    reg       copied_reg;
    reg       word_reg;

    assign out_valid  = count_reg[1];
    assign state = {copied_reg, held_reg, count_reg[0], word_reg};

    always @(posedge clk) begin
        if (!rst_n) begin
            count_reg  <= 2'd0;
            held_reg   <= 1'b0;
            copied_reg <= 1'b0;
        end else if (load) begin
            count_reg  <= count_reg + 2'd1;
            held_reg   <= data[1];
            copied_reg <= word_reg;
        end
    end

    always @(posedge clk) begin
        if (load) word_reg <= data[0];
    end
endmodule
"""

# Faults are built in on purpose. count_reg[0] is the folded counter form
# (Q | a) & !(Q & b), 0 in reset for either Q, and _9_ is a copy of it.
# held_reg keeps its value in reset, and copied_reg takes word_reg in reset.
NETLIST = r"""module lg_selftest(clk, rst_n, load, data, out_valid, state);
  input clk;
  input rst_n;
  input load;
  input [1:0] data;
  output out_valid;
  output [3:0] state;
  wire run;
  wire hold;
  wire _1_;
  wire _2_;
  wire _3_;
  wire _4_;
  wire _5_;
  wire _6_;
  wire _7_;
  wire nload;
  wire _8_;
  AND2x2_ASAP7_75t_R _10_ (
    .A(rst_n),
    .B(load),
    .Y(run)
  );
  NAND2xp33_ASAP7_75t_R _11_ (
    .A(rst_n),
    .B(load),
    .Y(hold)
  );
  NAND2xp33_ASAP7_75t_R _12_ (
    .A(state[1]),
    .B(hold),
    .Y(_1_)
  );
  OA21x2_ASAP7_75t_R _13_ (
    .A1(state[1]),
    .A2(run),
    .B(_1_),
    .Y(_2_)
  );
  DFFHQx4_ASAP7_75t_R \count_reg[0]$_SDFFE_PN0P_  (
    .CLK(clk),
    .D(_2_),
    .Q(state[1])
  );
  AND2x2_ASAP7_75t_R _14_ (
    .A(rst_n),
    .B(data[1]),
    .Y(_3_)
  );
  DFFHQx4_ASAP7_75t_R \count_reg[1]$_SDFFE_PN0P_  (
    .CLK(clk),
    .D(_3_),
    .Q(out_valid)
  );
  BUFx2_ASAP7_75t_R _15_ (
    .A(state[2]),
    .Y(_4_)
  );
  DFFHQx4_ASAP7_75t_R \held_reg$_DFFE_PP_  (
    .CLK(clk),
    .D(_4_),
    .Q(state[2])
  );
  AND2x2_ASAP7_75t_R _16_ (
    .A(rst_n),
    .B(data[0]),
    .Y(_5_)
  );
  OR2x2_ASAP7_75t_R _17_ (
    .A(state[0]),
    .B(_5_),
    .Y(_6_)
  );
  DFFHQx4_ASAP7_75t_R \copied_reg$_SDFFE_PN0P_  (
    .CLK(clk),
    .D(_6_),
    .Q(state[3])
  );
  INVx1_ASAP7_75t_R _18_ (
    .A(load),
    .Y(nload)
  );
  AO22x1_ASAP7_75t_R _19_ (
    .A1(load),
    .A2(data[0]),
    .B1(nload),
    .B2(state[0]),
    .Y(_7_)
  );
  DFFHQx4_ASAP7_75t_R \word_reg$_DFF_P_  (
    .CLK(clk),
    .D(_7_),
    .Q(state[0])
  );
  DFFHQx4_ASAP7_75t_R _9_ (
    .CLK(clk),
    .D(_2_),
    .Q(_8_)
  );
endmodule
"""

# Flop name -> class the check must give it
EXPECTED = {
    "count_reg[0]$_SDFFE_PN0P_": "folded reset",
    "_9_": "folded reset",
    "held_reg$_DFFE_PP_": "missing reset",
    "copied_reg$_SDFFE_PN0P_": "not classified",
    "word_reg$_DFF_P_": "no reset",
}


def run(command, log):
    with open(log, "a") as f:
        return subprocess.run(command, stdout=f, stderr=subprocess.STDOUT).returncode


def main():
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        print("FAIL: FLOW_HOME must point to OpenROAD-flow-scripts/flow")
        return 1
    liberty = [os.path.join(flow, "platforms/asap7/lib/NLDM", name) for name in LIBERTY]
    work = tempfile.mkdtemp(prefix="flop_check_")
    os.makedirs(os.path.join(work, "rtl"))
    with open(os.path.join(work, "rtl", "lg_selftest.v"), "w") as f:
        f.write(RTL)
    with open(os.path.join(work, "netlist_in.v"), "w") as f:
        f.write(NETLIST)
    log = os.path.join(work, "run.log")

    # Same steps as run.sh for a unit alone
    steps = [
        [sys.executable, os.path.join(HERE, "cell_udps.py")] + sum((["--liberty", p] for p in liberty), [])
        + ["--flop-map", os.path.join(work, "flops.json"), "--rtl", os.path.join(work, "rtl"),
           os.path.join(work, "cells.v"),
           os.path.join(work, "netlist.v"), os.path.join(work, "netlist_in.v")],
        [sys.executable, os.path.join(HERE, "reset_bench.py"), os.path.join(work, "netlist_in.v"), "lg_selftest",
         os.path.join(work, "tb.v")],
        ["iverilog", "-g2005", "-o", os.path.join(work, "tb.vvp"), "-s", "tb_gate_reset",
         "-DGATE_FLOP_SCOPE=tb_gate_reset", os.path.join(work, "cells.v"), os.path.join(work, "netlist.v"),
         os.path.join(work, "tb.v")],
        ["vvp", "-n", os.path.join(work, "tb.vvp")],
    ]
    for step in steps:
        if run(step, log) != 0:
            print(open(log).read())
            print("FAIL: %s did not run" % os.path.basename(step[1] if step[0] == sys.executable else step[0]))
            return 1
    verdict = run([sys.executable, os.path.join(HERE, "flop_check.py"), os.path.join(work, "flops.json"), log,
                   "--rtl", os.path.join(work, "rtl"), "--out", os.path.join(work, "table.txt"),
                   "--list", os.path.join(work, "x_flops.txt")], os.path.join(work, "report.log"))
    with open(os.path.join(work, "report.log")) as f:
        print("".join("  " + text for text in f).rstrip())

    # The flops with a trial input must still work as flops
    with open(log) as f:
        if "PASS: every watched output known" not in f.read():
            print("FAIL: the reset check of the self-test netlist failed (files in %s)" % work)
            return 1

    found = {}
    with open(os.path.join(work, "x_flops.txt")) as f:
        for text in f:
            name, _, state, kind = text.rstrip("\n").split(" ", 3)
            found[name.split("u_dut.", 1)[1]] = kind.split(" (")[0]
    failures = 0
    for name, kind in sorted(EXPECTED.items()):
        if found.get(name) != kind:
            print("  %s: expected %s, got %s" % (name, kind, found.get(name, "not listed")))
            failures += 1
    for name in sorted(set(found) - set(EXPECTED)):
        print("  %s: listed as %s, expected known" % (name, found[name]))
        failures += 1
    if verdict == 0:
        print("  the check passed a netlist with a missing reset")
        failures += 1
    if failures:
        print("FAIL: %d flops of the self-test netlist classed wrongly (files in %s)" % (failures, work))
        return 1
    shutil.rmtree(work)
    print("PASS: the X flop check gives every flop of the self-test netlist its class and fails it")
    return 0


if __name__ == "__main__":
    sys.exit(main())
