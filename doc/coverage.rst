========
Coverage
========

Code coverage of the RTL is measured in Verilator, because the simulator of
``make test`` counts no line or branch coverage. ``make coverage`` builds every
unit testbench of ``dv/unit`` and the top-level testbench ``tb_top`` of both
builds with line and user coverage, runs every unit test on its seeds and a
chosen set of top-level runs, merges the results of each build and fails when
either figure of either build is below 90%. The top-level models also carry
the cover points listed below, which are bound into the RTL modules from
``dv/cover`` and are never part of the design or of ``make test``.

The command is ``make coverage`` (``COVER_JOBS`` sets the number of runs at
once, 3 by default). It needs the test programs of ``make cases``, which the
target builds first.

Measurement
===========

Builds and runs
---------------

Every model is built with ``--binary --timing --assert --coverage-line
--coverage-user``. Each run must exit with status 0 and print the pass line
of its testbench, and a run that fails, a model that does not build or a
coverage file that is missing fails the target.

=========  ================================================  =====================================
Figure     Runs merged                                       Source of the runs
=========  ================================================  =====================================
large      every unit test except ``csr_small`` and          ``dv/unit/*/files.f`` and their seeds,
           ``ras_small``, and the large top-level runs       ``dv/cover/top_runs.txt``
small      ``csr_small``, ``ras_small`` and the small        ``dv/unit/*/files.f`` and their seeds,
           top-level runs                                    ``dv/cover/top_runs.txt``
=========  ================================================  =====================================

A unit test belongs to the build whose parameters it is compiled with, so the
small figure takes only the two unit tests that define ``EB_SMALL``. The
top-level runs are those of the test list that start from reset, with one
seed for each test, build and set of plusargs. The runs that start from a
random state, the repeated seeds of ``uc1_upset`` and the known failure
``uc2_scatter`` are left out.

Line and branch figures
-----------------------

Verilator has no option for branch coverage. Its line coverage writes two
kinds of points, and both figures are taken from them over the files of
``rtl/`` (the SRAM models of ``rtl/macros`` excluded):

* A line point is placed on every block of statements (a process body, an arm
  of an ``if`` or a ``case`` item) and names the source lines that the block
  spans. The line figure counts source lines. A line is hit when every line
  point that spans it was executed at least once, summed over all instances of
  its module and all runs of the build.
* A branch point is placed on each of the two arms of every ``if`` (the arm
  that skips the body included when the source has no ``else``) and of every
  conditional operator. The branch figure counts these points together with
  the line points of ``case`` items, each taken as one branch of its
  ``case``. A branch is hit when it was taken at least once in any instance.

Lines inside a function or a loop body count once for the source line, and
code that a parameter of the build leaves out of the elaboration has no
points in that build. ``verilator_coverage --annotate`` writes the annotated
sources of each build to ``build/cover/annotate_large`` and
``annotate_small``, and ``build/cover/large_files.txt`` and
``small_files.txt`` give the figures per file.

Exclusions
----------

``dv/cover/exclusions.txt`` lists every excluded line with its reason, one
row per line. A listed line leaves both figures, for line points and for
branch points that start on it. No module or file is excluded as a whole,
and a row that matches no point of either build fails the target, so the
list follows the RTL.

Results
-------

RESULTS

Cover points
============

The cover points are ``cover property`` statements (named ``..._C``) in
collector modules, one per RTL module they watch, bound with ``bind`` so that
the RTL is unchanged:

==================  ==============  ==================================================
Collector           Bound into      Points
==================  ==============  ==================================================
``eb_cover_pair``   ``eb_pair``     closes, rollback and fence, core contract, I/O
                                    rules and atomic operations
``eb_cover_irq``    ``eb_irq_pair``  interrupt rules
``eb_cover_ras``    ``eb_ras``      error sources and kinds
``eb_cover_drain``  ``eb_drain``    manager errors and the firewall at drain
``eb_cover_sbuf``   ``eb_sbuf``     requests that meet inside the store buffer
``eb_cover_top``    ``eb_top``      block reset under traffic, requests that meet
                                    between pairs
==================  ==============  ==================================================

A point of a module that has several instances (a pair, a generate loop) is
hit when any instance hits it. ``build/cover/points.txt`` lists every point
with the number and names of the runs that hit it, over both builds, and the
target fails while a point is hit by no run. The tables name one run that
hits each point.

POINTS
