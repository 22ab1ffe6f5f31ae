# =============================================================================
# test_release_tables.py : release tables and layout check on made-up runs
# =============================================================================

import os
import subprocess
import sys
import time
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parent.parent
SCRIPT = ROOT / "syn" / "release_tables.py"
UNIT = "msg"
TOP = f"frp_{UNIT}"
BASE = Path("asap7") / TOP / "base"


def head():
    return subprocess.run(["git", "-C", str(ROOT), "rev-parse", "HEAD"], capture_output=True,
                          text=True, check=True).stdout.strip()


def stamp(offset):
    return time.strftime("%Y-%m-%dT%H:%M:%SZ", time.gmtime(time.time() + offset))


def write(path, text):
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(text)


def record(folder, commit, offset, tree="clean", changed=(), end=("clean", None)):
    lines = [f"commit {commit}", f"tree {tree}", f"time {stamp(offset)}"]
    lines += [f"changed {name}" for name in changed]
    if end:
        lines += [f"end_commit {end[1] or commit}", f"end_tree {end[0]}"]
    write(folder / "commit.txt", "\n".join(lines) + "\n")


# -----------------------------------------------------------------------------
# Run folders of one unit
# -----------------------------------------------------------------------------

SUMMARY = """top                frp_msg
period_ps          2778.0
cells              69
area_um2           7.7
registers          8
macros             0
wns_ps             1435.8
tns_ps             0.0
estimate_slack_ps  1430.5
failing_endpoints  0
latches            0
unmapped           0
"""

CHECKS = """== size
die_um 70.00 70.00
core_um 66.00 66.00
cells 108
macros 0
physical_cells 12
== routing
routed_nets 124
unrouted_nets 0
== wiring
wiring_faults 0
== timing WC
setup_worst_ps 1425.60
setup_total_ps 0.00
hold_worst_ps 67.80
hold_total_ps 0.00
recovery_worst_ps 1702.40
removal_worst_ps 95.30
== timing BC
setup_worst_ps 1629.70
setup_total_ps 0.00
hold_worst_ps 17.10
hold_total_ps 0.00
recovery_worst_ps 1711.90
removal_worst_ps 121.60
"""

NETLIST = f"""module {TOP} (clk_i, a_i, b_o);
  input clk_i;
  input a_i;
  output b_o;
endmodule
"""

CONSTRAINTS = """current_design frp_msg
create_clock -name clk -period 2778.0000 [get_ports {clk_i}]
set_clock_uncertainty 50.0000 clk
set_propagated_clock [get_clocks {clk}]
create_clock -name clk_io -period 2778.0000
set_clock_uncertainty 50.0000 clk_io
set_clock_latency -source 150.0000 [get_clocks {clk_io}]
set_input_delay 20.0000 -clock [get_clocks {clk_io}] -min -add_delay [get_ports {a_i}]
set_input_delay 916.7400 -clock [get_clocks {clk_io}] -max -add_delay [get_ports {a_i}]
set_output_delay 20.0000 -clock [get_clocks {clk_io}] -min -add_delay [get_ports {b_o}]
set_output_delay 916.7400 -clock [get_clocks {clk_io}] -max -add_delay [get_ports {b_o}]
"""


SPEF = """*SPEF "ieee 1481-1999"
*DESIGN "frp_msg"

*D_NET a_i 0.001
*CONN
*P a_i I
*END
"""


@pytest.fixture
def build(tmp_path):
    commit = head()
    syn = tmp_path / "syn" / UNIT
    record(syn, commit, -30)
    write(syn / "summary.txt", SUMMARY)
    write(syn / "time.txt", "elapsed_s 0.70 max_rss_kb 83968\n")
    write(syn / "checks.txt", "checks: passed\n")
    write(syn / "size.txt", "full\n")
    write(syn / "ref.findings", "")
    write(syn / f"{TOP}.v", NETLIST)

    pnr = tmp_path / "pnr" / UNIT
    record(pnr, commit, -20)
    write(pnr / "reports" / BASE / "6_layout_checks.rpt", CHECKS)
    write(pnr / "reports" / BASE / "5_route_drc.rpt", "")
    write(pnr / "logs" / BASE / "5_2_route.log", "Number of violations = 0\n")
    write(pnr / "results" / BASE / "6_final.v", NETLIST)
    write(pnr / "results" / BASE / "1_2_yosys.v", NETLIST)
    write(pnr / "results" / BASE / "6_final.sdc", CONSTRAINTS)
    write(pnr / "results" / BASE / "6_1_fill.sdc", CONSTRAINTS)
    write(pnr / "results" / BASE / "6_final.spef", SPEF)
    write(pnr / "results" / BASE / "1_synth.sdc",
          CONSTRAINTS.replace("set_propagated_clock [get_clocks {clk}]",
                              "set_clock_latency 150.0000 [get_clocks {clk}]"))
    write(pnr / "results" / BASE / "1_2_yosys.sdc",
          (ROOT / "syn" / "frp_root_port.sdc").read_text())
    write(pnr / "time.txt", "elapsed_s 68.80 max_rss_kb 401408\n")

    equiv = tmp_path / "eq" / UNIT
    record(equiv, commit, -10)
    write(equiv / "status.txt", "exit 0 run_time_s 3\n")
    write(equiv / "time.txt", "elapsed_s 2.40 max_rss_kb 95232\n")
    write(equiv / "in" / "net.v", NETLIST)
    return tmp_path


def run(build, *extra, units=(UNIT,), flows=("synth-unit", "layout", "equiv")):
    arguments = [sys.executable, str(SCRIPT), "--build", str(build)]
    if units:
        arguments += ["--units", *units]
    if flows:
        arguments += ["--flows", *flows]
    return subprocess.run(arguments + list(extra), capture_output=True, text=True)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

def test_tables_written(build):
    result = run(build)
    assert result.returncode == 0, result.stderr
    text = result.stdout
    assert "Generated by syn/release_tables.py" in text
    assert head()[:12] in text
    assert "msg   108    0       70.00 x 70.00  124     0         0    +1,425.6  +67.8" in text
    assert "+1,629.7  +17.1    +1,711.9     +121.6      Pass" in text
    assert "Equivalent, exit 0" in text
    assert "msg   full  69     7.7" in text


def test_changed_tree_refused(build):
    record(build / "pnr" / UNIT, head(), -20, tree="changed", changed=[" M syn/config.mk"])
    result = run(build)
    assert result.returncode == 1
    assert "pnr-layout msg: ran on a changed tree" in result.stderr
    assert result.stdout == ""


def test_other_commit_refused(build):
    record(build / "eq" / UNIT, "0" * 40, -10)
    result = run(build)
    assert result.returncode == 1
    assert "equiv-unit msg: ran on commit 000000000000" in result.stderr


def test_missing_figure_refused(build):
    summary = build / "syn" / UNIT / "summary.txt"
    summary.write_text(SUMMARY.replace("wns_ps             1435.8\n", ""))
    result = run(build)
    assert result.returncode == 1
    assert "has no 'wns_ps'" in result.stderr


def test_unreadable_figure_refused(build):
    checks = build / "pnr" / UNIT / "reports" / BASE / "6_layout_checks.rpt"
    checks.write_text(CHECKS.replace("hold_worst_ps 17.10", "hold_worst_ps nan"))
    result = run(build)
    assert result.returncode == 1
    assert "not a finite number" in result.stderr


def test_stale_file_refused(build):
    status = build / "eq" / UNIT / "status.txt"
    old = time.time() - 3600
    os.utime(status, (old, old))
    result = run(build)
    assert result.returncode == 1
    assert "predates the run's commit record" in result.stderr


def test_layout_before_synthesis_refused(build):
    record(build / "pnr" / UNIT, head(), -40)
    result = run(build)
    assert result.returncode == 1
    assert "pnr-layout msg started before synth-unit msg" in result.stderr


def test_failed_layout_check_given(build):
    checks = build / "pnr" / UNIT / "reports" / BASE / "6_layout_checks.rpt"
    checks.write_text(CHECKS.replace("hold_worst_ps 17.10", "hold_worst_ps -1.50"))
    result = run(build)
    assert result.returncode == 0, result.stderr
    assert "-1.5" in result.stdout and "Fail" in result.stdout


def check_layout(build):
    return subprocess.run([sys.executable, str(ROOT / "syn" / "check_layout.py"),
                           str(build / "pnr" / UNIT), TOP], capture_output=True, text=True)


def check_report(build, old, new):
    checks = build / "pnr" / UNIT / "reports" / BASE / "6_layout_checks.rpt"
    checks.write_text(CHECKS.replace(old, new))
    return check_layout(build)


def test_layout_check_fails_on_removal(build):
    result = check_report(build, "removal_worst_ps 121.60", "removal_worst_ps -0.40")
    assert result.returncode == 1
    assert "removal slack -0.4 ps at BC" in result.stdout


def test_layout_check_fails_on_recovery(build):
    result = check_report(build, "recovery_worst_ps 1702.40", "recovery_worst_ps -3.00")
    assert result.returncode == 1
    assert "recovery slack -3.0 ps at WC" in result.stdout


def test_layout_check_fails_without_reset_figures(build):
    checks = build / "pnr" / UNIT / "reports" / BASE / "6_layout_checks.rpt"
    checks.write_text(CHECKS.replace("removal_worst_ps 121.60", "removal_worst_ps none"))
    assert check_layout(build).returncode == 1
    checks.write_text(CHECKS.replace("recovery_worst_ps 1711.90\n", ""))
    result = check_layout(build)
    assert result.returncode == 1
    assert "section 'timing BC' has no 'recovery_worst_ps'" in result.stdout


def test_layout_check_refuses_reference_pin(build):
    sdc = build / "pnr" / UNIT / "results" / BASE / "6_final.sdc"
    sdc.write_text(CONSTRAINTS.replace("-max -add_delay [get_ports {a_i}]",
                                       "-max -add_delay -reference_pin [get_pins {r/CLK}] "
                                       "[get_ports {a_i}]"))
    result = check_layout(build)
    assert result.returncode == 1
    assert "port delay counted from a register pin" in result.stdout


def test_layout_check_fails_on_unclean_flow(build):
    write(build / "pnr" / UNIT / "time.txt",
          "Command terminated by signal 15\nelapsed_s 68.80 max_rss_kb 401408\n")
    result = check_layout(build)
    assert result.returncode == 1
    assert "the flow did not end cleanly" in result.stdout


def test_layout_check_fails_on_other_netlist(build):
    write(build / "syn" / UNIT / f"{TOP}.v", NETLIST.replace("output b_o;", "output b_o;\n"))
    result = check_layout(build)
    assert result.returncode == 1
    assert "1_2_yosys.v is not the netlist in" in result.stdout


def test_layout_check_fails_on_failed_synthesis_checks(build):
    write(build / "syn" / UNIT / "checks.txt", "checks: failed, 1 findings\n")
    result = check_layout(build)
    assert result.returncode == 1
    assert "the synthesis checks did not pass" in result.stdout


def test_layout_check_fails_on_added_exception(build):
    path = Path("results") / BASE / "6_final.sdc"
    write(build / "pnr" / UNIT / path,
          CONSTRAINTS + "set_false_path -hold -to [get_ports {b_o}]\n")
    result = check_layout(build)
    assert result.returncode == 1
    assert f"{path.name} differs from the constraints read before the layout" in result.stdout


def test_layout_check_fails_on_period_changed_before_layout(build):
    faster = CONSTRAINTS.replace("-period 2778.0000 [get_ports", "-period 3000.0000 [get_ports")
    folder = build / "pnr" / UNIT
    write(folder / "results" / BASE / "1_synth.sdc",
          faster.replace("set_propagated_clock [get_clocks {clk}]",
                         "set_clock_latency 150.0000 [get_clocks {clk}]"))
    write(folder / "results" / BASE / "6_final.sdc", faster)
    result = check_layout(build)
    assert result.returncode == 1
    assert "6_final.sdc does not give clk the committed period" in result.stdout


def test_layout_check_fails_on_rounded_negative_slack(build):
    result = check_report(build, "hold_worst_ps 17.10", "hold_worst_ps -0.00")
    assert result.returncode == 1
    assert "hold slack -0.0 ps at BC" in result.stdout


def test_layout_check_fails_on_untimed_corner(build):
    checks = build / "pnr" / UNIT / "reports" / BASE / "6_layout_checks.rpt"
    checks.write_text(CHECKS.replace("setup_worst_ps 1629.70", "setup_worst_ps none"))
    result = check_layout(build)
    assert result.returncode == 1 and "Traceback" not in result.stderr
    checks.write_text(CHECKS.replace("setup_worst_ps 1629.70", "setup_worst_ps 1e+30"))
    result = check_layout(build)
    assert result.returncode == 1
    assert "no setup path was timed at BC" in result.stdout


def test_layout_check_fails_on_wiring_faults(build):
    result = check_report(build, "wiring_faults 0", "wiring_faults 2")
    assert result.returncode == 1
    assert "2 faults of the routed metal" in result.stdout


def test_layout_check_refuses_inout_port(build):
    write(build / "pnr" / UNIT / "results" / BASE / "6_final.v",
          NETLIST.replace("(clk_i, a_i, b_o)", "(clk_i, a_i, b_o, c_io)")
          .replace("output b_o;", "output b_o;\n  inout c_io;"))
    result = check_layout(build)
    assert result.returncode == 1
    assert "has an inout port" in result.stdout


def test_layout_check_refuses_half_end_record(build):
    folder = build / "pnr" / UNIT
    record(folder, head(), -20, end=None)
    with (folder / "commit.txt").open("a") as stream:
        stream.write("end_tree clean\n")
    result = check_layout(build)
    assert result.returncode == 1 and "Traceback" not in result.stderr
    assert "only one of 'end_commit' and 'end_tree'" in result.stdout


def test_missing_units_named(build):
    result = run(build, units=(), flows=())
    assert result.returncode == 1
    assert "folder" in result.stderr and "syn/full is missing" in result.stderr
    named = [line for line in result.stderr.splitlines()
             if line.startswith("release_tables: units without every run folder:")]
    assert named and "dl_rx" in named[0] and " msg" not in named[0]


def test_layout_check_fails_on_changed_tree(build):
    folder = build / "pnr" / UNIT
    record(folder, head(), -20, tree="changed", changed=[" M syn/config.mk"])
    result = check_layout(build)
    assert result.returncode == 1, result.stdout
    assert "tree changed, NOT A RUN OF THIS COMMIT: 1 tracked files differed" in result.stdout
    assert "the layout started on a tree that was changed" in result.stdout
    assert result.stdout.splitlines()[-1].endswith(f"commit {head()[:12]}, tree changed")


def test_layout_check_fails_without_record(build):
    folder = build / "pnr" / UNIT
    (folder / "commit.txt").unlink()
    result = subprocess.run([sys.executable, str(ROOT / "syn" / "check_layout.py"), str(folder),
                             TOP], capture_output=True, text=True)
    assert result.returncode == 1
    assert "commit.txt is missing" in result.stdout


def test_change_during_run_refused(build):
    record(build / "pnr" / UNIT, head(), -20, end=("changed", None))
    result = run(build)
    assert result.returncode == 1
    assert "pnr-layout msg: at the end of the run the tree was changed" in result.stderr


def test_unfinished_run_refused(build):
    record(build / "syn" / UNIT, head(), -30, end=None)
    result = run(build)
    assert result.returncode == 1
    assert "synth-unit msg: the run did not finish or wrote no end record" in result.stderr


def test_layout_check_fails_on_change_during_run(build):
    folder = build / "pnr" / UNIT
    record(folder, head(), -20, end=("changed", None))
    result = check_layout(build)
    assert result.returncode == 1, result.stdout
    assert "NOT A RUN OF THIS COMMIT: at its end the tree was changed" in result.stdout
    assert result.stdout.splitlines()[-1].endswith("tree clean, changed during the run")


def test_layout_check_fails_on_synthesis_of_changed_tree(build):
    record(build / "syn" / UNIT, head(), -30, tree="changed", changed=[" M rtl/msg/frp_msg.sv"])
    result = check_layout(build)
    assert result.returncode == 1
    assert "synthesis started on a tree that was changed" in result.stdout


def test_layout_check_refuses_repeated_key(build):
    result = check_report(build, "setup_worst_ps 1425.60",
                          "setup_worst_ps -16.00\nsetup_worst_ps 1425.60")
    assert result.returncode == 1
    assert "'setup_worst_ps' given twice in section 'timing WC'" in result.stdout


def test_layout_check_refuses_unexpected_key(build):
    result = check_report(build, "wiring_faults 0", "wiring_faults 0\nunrouted_net n1")
    assert result.returncode == 1
    assert "unexpected key 'unrouted_net' in section 'wiring'" in result.stdout


def test_layout_check_refuses_fractional_count(build):
    checks = build / "pnr" / UNIT / "reports" / BASE / "6_layout_checks.rpt"
    checks.write_text(CHECKS.replace("unrouted_nets 0", "unrouted_nets 0.5"))
    result = check_layout(build)
    assert result.returncode == 1
    assert "'unrouted_nets' is '0.5', not a count" in result.stdout
    checks.write_text(CHECKS.replace("cells 108", "cells many"))
    result = check_layout(build)
    assert result.returncode == 1
    assert "'cells' is 'many', not a count" in result.stdout


def test_layout_check_refuses_unnamed_unrouted_nets(build):
    result = check_report(build, "unrouted_nets 0", "unrouted_nets 0\nunrouted_net n1")
    assert result.returncode == 1
    assert "1 unrouted_net lines for 0 unrouted nets" in result.stdout


def test_layout_check_fails_on_total_negative_slack(build):
    result = check_report(build, "hold_total_ps 0.00\nrecovery_worst_ps 1711.90",
                          "hold_total_ps -3.20\nrecovery_worst_ps 1711.90")
    assert result.returncode == 1
    assert "total negative hold slack -3.2 ps at BC" in result.stdout


def test_layout_check_fails_on_changed_fill_constraints(build):
    fill = build / "pnr" / UNIT / "results" / BASE / "6_1_fill.sdc"
    fill.write_text(CONSTRAINTS.replace("set_clock_uncertainty 50.0000 clk\n",
                                        "set_clock_uncertainty 10.0000 clk\n"))
    result = check_layout(build)
    assert result.returncode == 1
    assert "6_1_fill.sdc, which the final report reads, differs" in result.stdout


def test_layout_check_fails_without_extracted_parasitics(build):
    spef = build / "pnr" / UNIT / "results" / BASE / "6_final.spef"
    spef.write_text(SPEF.split("*D_NET")[0])
    result = check_layout(build)
    assert result.returncode == 1
    assert "6_final.spef holds no net" in result.stdout
    spef.unlink()
    result = check_layout(build)
    assert result.returncode == 1
    assert "cannot check the parasitics" in result.stdout


def test_check_that_cannot_run_refused(build):
    (build / "pnr" / UNIT / "results" / BASE / "6_final.spef").unlink()
    result = run(build)
    assert result.returncode == 1
    assert "layout check of msg could not run" in result.stderr


def both_constraints(build, old, new):
    folder = build / "pnr" / UNIT / "results" / BASE
    for name in ("1_synth.sdc", "6_final.sdc", "6_1_fill.sdc"):
        path = folder / name
        path.write_text(path.read_text().replace(old, new))


def test_layout_check_fails_on_uncertainty_changed_before_layout(build):
    both_constraints(build, "set_clock_uncertainty 50.0000 clk\n",
                     "set_clock_uncertainty 10.0000 clk\n")
    result = check_layout(build)
    assert result.returncode == 1
    assert "6_final.sdc lacks 1 clock lines of the committed constraints" in result.stdout
    assert "'set_clock_uncertainty 10.0000 clk'" in result.stdout


def test_layout_check_fails_on_port_delay_changed_before_layout(build):
    both_constraints(build, "set_input_delay 916.7400 -clock [get_clocks {clk_io}]",
                     "set_input_delay 100.0000 -clock [get_clocks {clk_io}]")
    result = check_layout(build)
    assert result.returncode == 1
    assert "6_final.sdc has 1 lines that the committed constraints do not give" in result.stdout
    both_constraints(build, "set_input_delay 100.0000 -clock [get_clocks {clk_io}]",
                     "set_input_delay 916.7400 -clock [get_clocks {clk}]")
    result = check_layout(build)
    assert result.returncode == 1
    assert "6_final.sdc has 1 lines that the committed constraints do not give" in result.stdout


def test_layout_check_fails_on_exception_added_before_layout(build):
    both_constraints(build, "set_propagated_clock [get_clocks {clk}]\n",
                     "set_propagated_clock [get_clocks {clk}]\n"
                     "set_false_path -hold -to [all_outputs]\n")
    result = check_layout(build)
    assert result.returncode == 1
    assert "'set_false_path -hold -to [all_outputs]'" in result.stdout


def test_layout_check_fails_on_unrouted_net(build):
    result = check_report(build, "unrouted_nets 0", "unrouted_nets 1\nunrouted_net n1")
    assert result.returncode == 1
    assert "1 unrouted nets, first ['n1']" in result.stdout


def test_layout_check_fails_on_router_violation(build):
    folder = build / "pnr" / UNIT
    write(folder / "reports" / BASE / "5_route_drc.rpt",
          "violation type: Short\n\tsrcs: net1 net2\n\tbbox = ( 1, 2 ) - ( 3, 4 ) on Layer M2\n")
    write(folder / "logs" / BASE / "5_2_route.log", "Number of violations = 1\n")
    result = check_layout(build)
    assert result.returncode == 1
    assert "1 router DRC violations" in result.stdout
    write(folder / "logs" / BASE / "5_2_route.log", "Number of violations = 0\n")
    result = check_layout(build)
    assert result.returncode == 1
    assert "ends with 0 violations" in result.stdout


def test_layout_check_fails_on_missing_minimum_delay(build):
    folder = build / "pnr" / UNIT / "results" / BASE
    for name in ("6_final.sdc", "6_1_fill.sdc"):
        (folder / name).write_text(CONSTRAINTS.replace(
            "set_output_delay 20.0000 -clock [get_clocks {clk_io}] -min -add_delay "
            "[get_ports {b_o}]\n", ""))
    result = check_layout(build)
    assert result.returncode == 1
    assert "1 ports lack a minimum or maximum delay, first ['b_o']" in result.stdout
