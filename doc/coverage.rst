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

The following table gives the figures measured by ``make coverage`` on the RTL of this revision. The run took 12.7 minutes with the build, ran 62 tests and got a coverage file from every one.

============  =================  =======  ==================  =======
Unit          Lines hit/total    Lines    Branches hit/total  Branches
============  =================  =======  ==================  =======
common        45/45              100.0 %  20/20               100.0 %
dl_rx         365/408            89.5 %   84/84               100.0 %
dl_tx         389/389            100.0 %  127/128             99.2 %
ib_bridge     458/468            97.9 %   120/138             87.0 %
link_ctrl     102/103            99.0 %   39/40               97.5 %
msg           34/34              100.0 %  16/16               100.0 %
ob_tracker    968/983            98.5 %   336/352             95.5 %
regs          321/321            100.0 %  78/80               97.5 %
replay        220/220            100.0 %  67/68               98.5 %
rx_buf        600/603            99.5 %   68/68               100.0 %
tlp_check     246/264            93.2 %   55/58               94.8 %
tx_queue      291/292            99.7 %   80/82               97.6 %
Total         4039/4130          97.8 %   1090/1134           96.1 %
============  =================  =======  ==================  =======

The whole RTL meets the target for lines and for branches. Two units are below 90 % on their own: the lines of ``dl_rx`` (89.5 %) and the branches of ``ib_bridge`` (87.0 %). In both, most of the misses are in functions of the unit package (``frp_dl_rx_pkg.sv`` and ``frp_ib_bridge_pkg.sv``). The summary lists every line and branch arm that no test reached, by file and line.

Four tests failed in the run and their coverage is counted: ``sequence_wrap_replay``, ``inbound_write_sizes``, ``outbound_write_strobes`` and ``throughput_both_ways``.

3 Limits
========

The RTL holds no cover properties, so ``--coverage-user`` adds no points and the summary reports none. The cover points of the test plan are counted by the testbench and printed per test (Verification Datasheet, section 5), and are not collected by this target. Toggle and expression coverage are not measured.
