#!/usr/bin/env python3

import os
import re
import subprocess
import sys
import tempfile

REPORT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "report.py")

SOURCE = """module ipr_demo (input wire clk, input wire a, output reg q);
  always @(posedge clk) begin
    if (a) q <= 1'b1;
    else q <= 1'b0;
  end
endmodule
"""


def point(fields, count):
    key = "".join(f"\x01{name}\x02{value}" for name, value in fields)
    return f"C '{key}' {count}\n"


def rtl_points():
    name = "rtl/ipr_demo.v"
    return [
        point([("f", name), ("l", 2), ("n", 3), ("t", "line"), ("page", "v_line/ipr_demo"),
               ("o", "block"), ("S", "2"), ("h", "tb.u")], 40),
        point([("f", name), ("l", 3), ("n", 5), ("t", "branch"), ("page", "v_branch/ipr_demo"),
               ("o", "if"), ("S", "3"), ("h", "tb.u")], 12),
        point([("f", name), ("l", 4), ("n", 5), ("t", "branch"), ("page", "v_branch/ipr_demo"),
               ("o", "else"), ("S", "4"), ("h", "tb.u")], 28),
    ]


def cover_point(label, count):
    return point([("f", "dv/checkers/ipr_cov_points.sv"), ("l", 10), ("n", 3), ("t", "user"),
                  ("page", "v_user/ipr_cov_points"), ("o", label), ("S", "10"),
                  ("h", f"tb.u.u_cov.{label}")], count)


def run(folder, cover):
    data = os.path.join(folder, "merged.dat")
    with open(data, "w") as out:
        out.write("# SystemC::Coverage-3\n")
        out.writelines(rtl_points())
        out.writelines(cover_point(label, count) for label, count in cover)
    result = subprocess.run(
        [sys.executable, REPORT, data, "--goal", "90", "--exclusions", "exclusions.txt",
         "--rtl", "rtl/ipr_demo.v", "--uncovered", "uncovered.txt",
         "--cover-points", "cover_points.txt"],
        cwd=folder, capture_output=True, text=True)
    verdicts = re.findall(r"^(PASS|FAIL)  ", result.stdout, re.M)
    return result.returncode, verdicts, result.stdout + result.stderr


def main():
    cases = [
        ("every point hit", [("cp_one", 3), ("cp_two", 1)], True),
        ("one point missed", [("cp_one", 3), ("cp_two", 0)], False),
        ("no cover point", [], False),
    ]
    failures = 0
    with tempfile.TemporaryDirectory() as folder:
        os.mkdir(os.path.join(folder, "rtl"))
        with open(os.path.join(folder, "rtl", "ipr_demo.v"), "w") as out:
            out.write(SOURCE)
        with open(os.path.join(folder, "exclusions.txt"), "w") as out:
            out.write("# file kind \"source text\" reason\n")
        for name, cover, passes in cases:
            code, verdicts, output = run(folder, cover)
            # the coverage step counts the PASS lines, so they must agree with the exit code
            if passes:
                ok = code == 0 and verdicts == ["PASS", "PASS"]
            else:
                ok = code != 0 and "PASS" not in verdicts and len(verdicts) == 2
            print(f"{'PASS' if ok else 'FAIL'}  {name}: exit {code}, verdicts {' '.join(verdicts)}")
            if not ok:
                failures += 1
                print(output)
    print(f"{len(cases) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
