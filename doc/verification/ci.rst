Continuous integration
======================

``make ci`` runs every check of the block as one goal of a single make, on as many job slots as the machine has cores (``.ci/run`` gives ``-j`` the core count).
The checks are lint, elaboration, every test of ``dv/tests.mk``, the formal proofs, the mutants and the two checks of the coverage report.
Each check writes its verdict to ``build/checks/NAME`` and its start, end and processor seconds to ``build/checks/NAME.time``.
``dv/common/summary.sh`` counts the verdicts and lists the wall and processor time of every check, build and forked link case, longest first, with its start after the first check.
It closes with the number of checks running at once on average, which is their summed wall time over the run's span, and their processor seconds in all.
``.ci/run`` installs what the checks need and closes with the line ``N passed, N failed``.

The coverage report gives two verdicts.
``coverage`` passes when the merge found passing tests, every unit and every covergroup has data, and every unit and the whole design reach 90% of their lines and of their branches.
``coverage-points`` passes when every bin of the test plan's cover points that is not excluded was hit.
Both fail when the report cannot run or stops early.

Known failures
--------------

A failing check counts as known, and not as failed, only when its line in the known-issues list excuses each check line that failed.
The line begins with the check's name in double back-quotes, and each excused check line follows as a nested bullet, word for word in double back-quotes.

.. code-block:: rst

   * ``test-link_ppm_plus`` fails on the slave's echo return loss enhancement alone (49.9 dB against 50). ...

     - ``slave: echo return loss enhancement 49.9 dB, at least 50 dB``

A test that fails repeats its ``CHECK FAILED:`` and ``FAIL:`` lines after its status line, each behind the test's name (``dv/common/judge_test.sh``), and ``make ci`` keeps that output as ``build/checks/test-NAME.log``.
The cover point check writes ``build/checks/coverage-points.log`` in the same form, with one check line a cover point that has a missed or waiting bin.
``dv/common/summary.sh`` counts a listed check as known when its log holds ``NAME: fail``, one ``NAME: FAIL: N of M checks failed`` and exactly N lines ``NAME: CHECK FAILED: TEXT``, each TEXT one that the line excuses, where NAME is the check's name without ``test-``.
Anything else fails the run, for example a check line that the list does not name, a time-out, a build error, a crash, a log that cannot be read, or fewer check lines than failed checks, as when a unit harness stops printing them after 30.
The line and branch check writes no such log, so it cannot be excused.
The summary also names each excused line that no longer fails, so that the list can be brought up to date.

Schedule
--------

Make starts the goals in the order given as slots come free, and a goal waits only for its own prerequisites.
Note that make starts a goal whose prerequisite was still running only after it has started every goal that did not wait, so the order below is kept by locks rather than by prerequisites where it matters.

* The cold start link test and the three link tests with a cold start of their own (the two crystal offset tests and the crossed pair) come first, then the two longest replay tests (``replay_retrain``, whose run forks ``replay_slave``, and ``replay_master``) and the two proofs that take longest (``seq_pair`` and ``seq_cover_slave``). The first of the link tests builds the link harness, and the other three wait on its lock. Started with the link tests, ``replay_retrain`` (573 s) ends within their span.
* The cold start's run forks the link cases that start from data mode (see below). Each of those cases waits for the cold start's run and then only reads its own result.
* The echo canceller, equalizer, register and replay harnesses are built once each as prerequisites of their tests, so that none of their tests holds a slot while another builds.
* Five unit model tests run the binary of another test with the same harness and sources (``tlm_ted_bounds``, ``tlm_rxfe_bounds``, ``tlm_tx_guard``, ``tlm_stream_session`` and ``tlm_seq_ready``, see ``NAME_BUILD`` in ``dv/common/sim.mk``). Both tests of a pair build into the first one's folder under a lock, and the second build finds every output up to date.
* ``replay_slave`` is forked from the run of ``replay_retrain`` at its retrain command, up to which the two runs are the same (Replay of one end against the model, section Tests). It waits for that run and then only reads its own result.
* Each mutant is a goal of its own that waits only for its catching test, so the mutants run beside the link tests instead of after every other check. A mutant runs its catching test alone, on its own copy of the RTL.
* The coverage report waits for every test.

The link harness build uses as many compile jobs as make has slots (``LINK_BUILD_JOBS``), because every link test waits for it.
The simulator leaves its compile jobs to a calling make's job server when there is one, and then compiled one file at a time while the other slots were taken, so the link harness is built without the caller's ``MAKEFLAGS``.
The other builds keep two jobs each (``BUILD_JOBS``).
The link harness's start-up code is compiled without optimization, because it runs once and its largest file took 70 processor seconds at ``-O2`` against 4 at ``-O0``. The code that runs every cycle stays at ``-O2``.

Every harness build passes its compiles through ccache where it is installed (``.ci/run`` installs it), with the cache in ``build/ccache``.
Most of a unit harness build is the testbench, the bit-exact model and the simulator's runtime, which are the same for every build of a run, and a mutant's copy of the RTL differs in one line.
A second build of the agc harness from a copy of the RTL took 8 processor seconds against 55 for the first.
The cache starts empty in a fresh clone, so a result never comes from an earlier run.
Verilator's threads do not pay for the link harness (see the throughput section of the link notes), so every simulation runs on one thread.

Converged start
---------------

Twenty-six of the thirty-four link tests of CI begin where both ends first reach data mode from cold start on reference loop 1, with the same crystals, seed and register settings.
Their state at that cycle is the same for all of them, so the run of ``link_cold_start`` forks one process a case at that cycle, and each case then runs from the state of both ends, the loop model and the harness that its own cold start would have reached.
The activation (about 176,500 symbols, 8.5 million clock cycles of both ends) is thus simulated once instead of 27 times.
The cases are the four reset tests, receive backpressure, rate change, impulse burst, PAM-4, the two AGC steps, the margin retrain, the seven silent-line cases, the small AGC step, the long impulse, the two beta ramps, the two constellation applies in data mode and the two cases of the first reset cycle.
The six silent-line cases of a reset or a cut end once both ends have left data mode, and each took 7 to 14 processor seconds after the fork.
The cold start, the crystal offset tests and the crossed pair run from reset as before, because their set-up differs or, for the cold start, because its activation is under test.

* A forked case first checks that ``o_link_up`` is high at both ends, and it keeps every check of its cold start, so its check count and verdict are those of the test run alone.
* Its log begins with the cold start's log up to the fork, and it writes its own coverage file, so the coverage report merges it as before.
* The burst model is loaded without its schedule in the forked run, which the impulse case needs. It draws no noise sample until a burst starts, so the other cases see the same noise as before.
* A case whose cold start does not reach data mode fails with a log that says so, and a case whose process does not end in time fails as a time-out.
* ``make test-NAME`` for one of these cases alone forks it from a cold start of its own, which ends with the case.

On an earlier design, three cases forked from one cold start at master cycle 3,667,035 (both ends in data mode at 152,792 and 152,738 symbols) gave the verdicts and check counts of their runs from reset, shown below.

.. list-table::
   :header-rows: 1

   * - case
     - result
     - clock cycles of both ends, with the activation
   * - link_rx_backpressure
     - pass, 25 checks
     - 7,813,914
   * - link_impulse_burst
     - pass, 23 checks, the burst recovered in data mode with 743 beats marked suspect
     - 7,813,903
   * - link_agc_step_master
     - fail, 8 of 27 checks, the master retrains with the burst cause (6) at 165,000 symbols
     - 9,733,850

We use the operating system's copy of the process instead of the simulator's save and restore, because the harness holds callbacks, random engines and queues that a saved file would have to follow field by field. The copy takes all of it, so a case cannot start from a state that differs from its own cold start.

Wall time
---------

The target is 1,800 s for ``make ci`` on an 8-core machine.
The last run, on a fresh clone of commit 7d0d539 (the release RTL with the check of ``GAIN`` after a reset and mutant rows m33 and m34), took 2,477 s and missed the target.
It closed with 142 passed, 0 failed, with ``test-link_ppm_plus``, ``test-ec_data_mode`` and ``coverage-points`` known.
Its checks ran 6.7 at once on average and used 16,535 processor seconds, of which the two new mutant rows took 341.
The run before it, on a fresh clone of commit a5d1a15, ran the same checks but those two rows in 1,402 s and closed with 140 passed, 0 failed and the same three known.
Its checks ran 6.7 at once on average and used 9,379 processor seconds.
Both runs were bound by their total work, and why the same checks took 1.7 times the processor seconds in the last run was not looked into.
The run before it, on commit 5463f85 with two model runs at low priority beside it, took 1,366 s and used 8,464 processor seconds, with the same checks failing but a cover point line of the known-issues list that named one bin fewer than the run hit.
An earlier run, on a fresh clone of commit fb1e27a, took 3,872 s with the sign-off runs sharing the machine at loads of 20 to 30 and closed with 127 passed, 6 failed, of which the harness faults were fixed (``tlm_mon``'s wall-time limit, the replay harness's quiet time at rate step 2, and the register tests' wait for phase 1).
The run before that, on an earlier merged design, took 1,311 s (116 checks passed, 0 failed, 9 failing checks known).
The run before it, on a fresh clone with the margin fork, the compiler cache, the unoptimized start-up code, the earlier replay tests and the four cover runs at rate steps 2 to 5, took 1,938 s with little other work on the machine, and 1,955 s in a second run.
Its checks ran 6.2 at once on average and used 12,280 processor seconds.
The longest chain was the link harness build, then ``link_cold_start`` (1,168 s from its start, 3,295 processor seconds with its forked cases) and the cases forked from it, of which the rate change ended last (1,015 s from the fork).
The cover runs ended within that chain (``link_rate5_pam4`` took 822 s).
The run before these changes took 1,975 and 2,006 s with other work on the machine and used 12,781 processor seconds, and the run before the converged start gave 2,520 s.

We also measured the changes one at a time, in processor seconds.

.. list-table::
   :header-rows: 1

   * - change
     - before
     - after
   * - margin retrain forked from the converged start
     - 615 processor seconds and 904 s from reset, of which the activation is about 7.3 million of its cycles
     - ``make test-link_margin``, forked from a cold start of its own on the merged design, passed 34 checks in 14.5 million cycles of both ends with the activation, and used 324 processor seconds after the fork
   * - link harness start-up code at ``-O0``
     - 344 processor seconds to build
     - 302 at a load of 34
   * - compiler cache, agc harness built again from a copy of the RTL
     - 55 processor seconds
     - 8
   * - compiler cache, mutant m01 (``tlm_tx``)
     - 94 processor seconds
     - 50
   * - compiler cache, mutant m15 (``ec_bounds``)
     - 134 processor seconds
     - 69
   * - replay tests started with the link tests
     - ``replay_retrain`` ended the run at 2,001 s
     - ends within the link tests' span

If the other mutants gain as much as m01 and m15, the mutants drop by about 1,500 processor seconds, and the run by about 1,900 in all, to about 11,000 processor seconds with the miter proof of m31 (116) added.
On 8 cores that is at least 1,380 s, and the longest chain (the link harness build, the activation and the rate change) took 1,373 s in the run of 1,938 s, so a run on a machine with no more load than then should meet the target.
This is an estimate and not a measurement.

The four cover runs at rate steps 2 to 5 joined CI after that run.
They simulate 38.5 million cycles of both ends from reset, about 1,700 processor seconds, which raises the estimate to about 12,700 processor seconds, or at least 1,590 s on 8 cores.
The longest of them, ``link_rate5_pam4`` (14.8 million cycles), starts as soon as the link harness is built and is shorter than the chain through the cold start's activation (7.3 million cycles) and its longest forked case, the master's soft reset (14.7 million) or the rate change (10.3 million, but last to end in the measured run).
That chain therefore stays the longest, but the run is now bound by its total work more than by any chain, so the target is at risk even on a machine with no other load.
The runs on the release RTL met it in 1,366 and 1,402 s.

Two later changes take work out of the run and keep every check.
We measured each on its own checks, not in a whole run, on the shared machine at a load of 16 to 21.

.. list-table::
   :header-rows: 1

   * - change
     - before
     - after
   * - ``replay_slave`` forked from the run of ``replay_retrain``
     - ``make test-replay_slave`` from reset used 173 processor seconds: data mode at symbol 142,118, 145,245 symbols, 3,065 received beats, 18 snapshots and 69,033,532 checks
     - the copy forked at symbol 145,117 passed with exactly those figures after 128 more symbols, and ``make test-replay_retrain test-replay_slave REPLAY_BRANCHES=replay_slave`` used 363 processor seconds for both, that is the retrain's 293,663 symbols and the copy's 128
   * - one build for the two tests of each unit model harness
     - the second build of each pair took 31.6 (``tlm_ted``), 37.7 (``tlm_rxfe``), 41.2 (``tlm_tx``), 42.3 (``tlm_stream``) and 45.9 (``tlm_seq``) processor seconds without the compiler cache, 199 in all
     - 0.1 to 0.2 processor seconds each, because every output of the first build was found up to date, and every test of the five pairs passed on the shared binary

In a fresh clone the compiler cache starts empty and both builds of a pair start together, so the cache does not make up for the second build, and the two changes save about 370 processor seconds, or 3% of the 12,300 that the last runs used.
Scaled with the work, the run of 1,955 s would have taken about 1,900 s, still above the target.
This is an estimate and not a measurement.

On a more loaded machine (25 to 42 on 8 cores) a check gets 5 to 15% of a core, builds take ten times their processor time, and checks with wall-clock limits fail that pass on a quieter machine (the ``stream_rx`` and ``stream_tx`` proofs at 900 s, ``seq_cover_slave`` at 1,800 s, and ``tlm_ted_bounds`` and ``tlm_tloop`` at 300 s).
The summary therefore gives each check's processor seconds beside its wall time.
Before these changes the link harness build compiled one file at a time (1,357 s), because the simulator leaves its job count to the calling make's job server and the slots were taken, and 13 link tests held 7 of the 8 slots while they waited on its lock.

The link tests simulated these clock cycles of both ends before the margin test was added, from the tests' own lengths and the activation of about 153,000 symbols.

.. list-table::
   :header-rows: 1

   * - test
     - millions of cycles, from reset
     - millions of cycles, forked
   * - link_cold_start
     - 12.6
     - 12.6
   * - link_reset_hard_master, link_reset_hard_slave, link_reset_soft_slave
     - 15.3 each
     - 8.0 each
   * - link_reset_soft_master (retrains to its 300,000-symbol budget)
     - 22.0
     - 14.7
   * - link_rate_change
     - 17.6
     - 10.3
   * - link_pam4
     - 10.2
     - 2.9
   * - link_agc_step_master, link_agc_step_slave
     - 9.7 each
     - 2.4 each
   * - link_rx_backpressure, link_impulse_burst
     - 7.8 each
     - 0.5 each
   * - link_crossed_pair
     - 8.8
     - 8.8
   * - link_ppm_plus, link_ppm_minus
     - 12.6 each
     - 12.6 each
   * - all 14
     - 177
     - 104

The changes of the round before saved the following.

.. list-table::
   :header-rows: 1

   * - change
     - saving
   * - converged start of ten link cases
     - 73 of the 177 million cycles, about 3,200 processor seconds at 23,000 cycles a second, and the longest link chain falls from the harness build and two rounds of 7 tests (about 35 million cycles) to the build, one activation and the master's soft reset (22 million cycles, about 960 processor seconds)
   * - link harness built outside the job server with one compile job a slot
     - its 307 processor seconds spread over 8 compile jobs instead of one
   * - only the four link tests that build or need the harness wait on its lock
     - 9 of the 13 slots that waited through the build now run unit tests and proofs
   * - a mutant runs as soon as its catching test has run
     - the mutant stage, which ran after every other check, now runs beside the link tests (``m01`` with its catching test took 163 processor seconds)
   * - every check in one make
     - proofs, unit tests and mutants fill the slots while the link tests run, and the coverage report waits only for the tests

On 8 free cores the run cannot take less than its longest chain, which is the link harness build followed by about 22 million cycles (the activation and the master's soft reset).
At the 37,000 to 90,000 cycles a second of a quiet machine that chain is 250 to 600 s after the build, and at the 23,000 of the loaded one it is about 960 s.
The link tests need about 4,500 processor seconds in all at the loaded rate, against 7,700 before.
The largest file of the harness build, the simulator's start-up code, took 70 processor seconds at ``-O2`` and 4 at ``-O0``, so that code is now compiled without optimization.

Weaknesses
----------

* The forked cases run as one make job, so during the link tests the machine carries up to twenty more simulations than make counts. The total work is lower, but the other checks then get a smaller share of the cores.
* The longest chain is the link harness build, the activation and the longest forked case. Only a faster harness or shorter cases shorten it.
* Tests and proofs have wall-clock limits, so a loaded machine fails checks that would pass. Their cycle watchdogs and proof depths bound them already.
* The other harnesses that are built inside a make (echo canceller, equalizer, registers and replay) still leave their compile jobs to the job server.
* A harness build skips its whole run, the C++ compile included, when no Verilog input or option has changed, so a change to a testbench's or model's C++ file alone leaves the old binary in place. After such a change, remove the harness's build folder (for example ``build/test/replay``) before the tests.
* The run's processor time counts only processes that were waited for, so a check ended by its time limit shows less than it used.
* Without ccache the builds run uncached. The results are the same, but the mutants then cost about 1,500 processor seconds more.
* On a shared machine the run gets one session's share of the processors, whatever its number of jobs, so its wall time there says little about the target.
