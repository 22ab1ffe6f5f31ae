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

The following table gives the totals of the recorded runs of ``make coverage`` in ``.ci/run``, each on a clean clone with an empty HOME and 8 cores. The RTL and testbenches of the current design are those of commit c611fd2, so the figures of that run stand for it. The cover point figures count the RTL cover properties only.

==========  ========  ========  ======================  ======================================
Commit      Lines     Branches  RTL cover properties    Note
==========  ========  ========  ======================  ======================================
87c1ad9     not kept  not kept  122 of 123 hit          The RTL and testbenches of c611fd2
c611fd2     98.6 %    98.1 %    122 of 123 hit          RTL and testbenches of the current design
e202366     98.5 %    98.3 %    110 of 111 hit          First commit with the second VC
==========  ========  ========  ======================  ======================================

The figures per unit of the later runs were not kept, so the following table cannot be regenerated for the current design. It gives the figures per unit measured by ``make coverage`` on commit e202366, the first with the second virtual channel in every unit.

============  =================  =======  ==================  =======
Unit          Lines hit/total    Lines    Branches hit/total  Branches
============  =================  =======  ==================  =======
common        84/84              100.0 %  40/40               100.0 %
dl_rx         424/467            90.8 %   92/92               100.0 %
dl_tx         461/461            100.0 %  164/164             100.0 %
ib_bridge     590/600            98.3 %   177/188             94.1 %
link_ctrl     215/217            99.1 %   80/80               100.0 %
msg           34/34              100.0 %  16/16               100.0 %
ob_tracker    1520/1531          99.3 %   474/480             98.8 %
regs          448/449            99.8 %   95/100              95.0 %
replay        263/263            100.0 %  84/84               100.0 %
rx_buf        1113/1119          99.5 %   155/158             98.1 %
tlp_check     280/296            94.6 %   63/66               95.5 %
tx_queue      566/570            99.3 %   202/202             100.0 %
Total         5998/6091          98.5 %   1642/1670           98.3 %
============  =================  =======  ==================  =======

On commit e202366 every unit met the target for lines and for branches. The lowest were the lines of ``dl_rx`` (90.8 %) and the branches of ``ib_bridge`` (94.1 %). In ``dl_rx`` most of the misses were in functions of the unit package.

One RTL cover property is waived in ``dv/tests/cover_waivers.txt``: ``cov_txq_pass_ido`` of the transmit queues, because every outbound TLP of the block carries the root's own ID, so nothing can pass by IDO at the top level. It is the one property left unhit on commits c611fd2 and 87c1ad9. The testbench points of the partner, the LPHY model and the tests are listed in the summary with their counts but are not part of the totals. ``make coverage`` fails on any of them that is listed with no hit, and both runs passed it.

3 Limits
========

The RTL cover properties are counted through ``--coverage-user`` and the bench cover points by the testbench (Verification Datasheet, section 5), and the summary lists both but totals only the RTL cover properties. A ``test.`` point is written only once the code that counts it has run, so a point that no test reaches is missing from the summary rather than unhit (Known Issues, section 3). Toggle and expression coverage are not measured.
