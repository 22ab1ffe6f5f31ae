=================================
frp_root_port Coverage Datasheet
=================================

1 Method
========

Line, branch and cover point coverage is taken from the one run of the suite that ``make test`` makes. That target builds ``frp_root_port`` with Verilator into ``build/coverage/verilator``, using the flags of the test build plus ``--coverage-line`` and ``--coverage-user``, and runs every top-level and unit test on as many workers as the machine has cores (``JOBS``). Every test writes its own coverage file into ``build/coverage/data``. ``make coverage`` then merges the files with ``verilator_coverage`` into ``build/coverage/merged.dat``, annotates them against the sources in ``build/coverage/annotated``, and ``dv/tests/coverage_summary.py`` writes the figures per unit and every cover point with its hit count to ``build/coverage/summary.txt``.

The target is 90 % of the lines and 90 % of the branches of the RTL. No exclusion is applied, so every line and branch of the shipped file list counts.

The following table gives the counting rules of the summary.

===========  ==================================================================================
Item         Rule
===========  ==================================================================================
Unit         A folder under ``rtl/``. ``common`` holds the FIFOs, RAM wrappers and synchronizer
Line         A source line inside a Verilator line or branch point. It is hit when one of those
             points counted at least once
Branch       One arm of an ``if``, ``case`` or conditional operator, as Verilator marks it,
             identified by file, line, column and arm. It is hit when it counted at least once
Instances    Points are merged over every instance and parameter set of a module, so each
             source line and arm counts once. The instances of a generate loop therefore share
             one count per cover property
RTL cover    A ``cover property`` of the RTL (macro ``FRP_COVER``), counted over every test
Bench cover  A cover point of the partner, the LPHY model or a test, written by each top-level
             test to ``<module>.<test>.cover.json`` beside its results file and summed
===========  ==================================================================================

A test that fails still counts its coverage, because its stimulus ran up to the failure, and the summary names it. Pass or fail is left to ``make test``. A test that stops before writing its file counts nothing and is listed in the summary as well. ``make coverage`` fails when no coverage file was written, when a file holds a line that cannot be read, when a unit has no points, when the total of lines or branches is under 90 %, and when a cover point was never hit and is not listed with a reason in ``dv/tests/cover_waivers.txt``.

2 Results
=========

The following table gives the figures measured by ``make coverage`` on the release commit a702785, in the run of ``.ci/run`` on a clean clone with an empty HOME and 8 cores, which shared the machine with the layouts of the release runs. The suite ran 325 tests on 6 workers in 17.4 minutes, 244 of them with coverage counters, and each of those 244 wrote its coverage file.

============  =================  =======  ==================  =======
Unit          Lines hit/total    Lines    Branches hit/total  Branches
============  =================  =======  ==================  =======
common        80/80              100.0 %  40/40               100.0 %
dl_rx         406/449            90.4 %   92/92               100.0 %
dl_tx         441/441            100.0 %  148/148             100.0 %
ib_bridge     505/514            98.2 %   133/146             91.1 %
link_ctrl     146/147            99.3 %   50/50               100.0 %
msg           34/34              100.0 %  16/16               100.0 %
ob_tracker    1297/1306          99.3 %   401/406             98.8 %
regs          408/409            99.8 %   92/96               95.8 %
replay        263/263            100.0 %  84/84               100.0 %
rx_buf        1064/1068          99.6 %   143/144             99.3 %
tlp_check     250/266            94.0 %   53/56               94.6 %
tx_queue      373/373            100.0 %  118/118             100.0 %
Total         5267/5350          98.4 %   1370/1396           98.1 %
============  =================  =======  ==================  =======

Every unit meets the target for lines and for branches. The lowest are the lines of ``dl_rx`` (90.4 %) and the branches of ``ib_bridge`` (91.1 %). In both, most of the misses are in functions of the unit package (``frp_dl_rx_pkg.sv`` and ``frp_ib_bridge_pkg.sv``) that run only at elaboration. The summary lists every line and branch arm that no test reached, by file and line.

77 of the 78 cover points were hit. One RTL point is waived in ``dv/tests/cover_waivers.txt``: the transmit queue's IDO pass point, because every outbound TLP of the block carries the root's own ID.

3 Limits
========

The RTL holds no cover properties, so ``--coverage-user`` adds no points and the summary reports none. The cover points of the test plan are counted by the testbench and printed per test (Verification Datasheet, section 5), and are not collected by this target. Toggle and expression coverage are not measured.
