Mutants
=======

The mutant table ``dv/mutants/mutants.tsv`` holds 32 one-line faults, each with the old and new text of its line and the test that must catch it.
These are deliberate test bugs, applied only to copies of the RTL.
``dv/mutants/draw.py`` draws the lines with ``shuf`` from a fixed random source, two or three a unit, half in control logic, and picks each fault from a fixed list of operators.
A unit is drawn once, when it first appears in ``dv/mutants/units.txt``, so later draws only add rows, and the table is committed before any run.
Rows m33 and m34 were not drawn. They were added with the check of ``GAIN`` after a reset in ``regs_reset``, which kills them.

``make mutants`` applies each row to its own copy of the RTL and runs its test on it (``MUTANT_IDS="m29 m30"`` runs chosen rows).
A row passes when its test fails on the copy.
A survivor passes only when ``dv/mutants/waivers.tsv`` gives its reason and ``dv/mutants/prove.sh`` proves it equivalent, with eqy from ``dv/mutants/equiv/<id>.eqy`` or with a SymbiYosys miter from ``dv/mutants/equiv/<id>.sby``.
A build error, a time-out, a baseline that fails, a failed proof or a line that is gone fail the row, because nothing was decided.

Register file rows
------------------

The register file's two rows were drawn with the register tests, after those tests were written.

.. list-table::
   :header-rows: 1

   * - row
     - line
     - fault
     - test
     - result
   * - m29
     - ``gdf_regs.sv`` 65, ``o_pready`` timing
     - ``!snap_wait`` to ``snap_wait``
     - ``regs_access``
     - killed: the first read after reset waits past 16 cycles
   * - m30
     - ``gdf_regs.sv`` 314, apply pulse
     - ``1'b1`` to ``1'b0``
     - ``regs_apply``
     - killed: the register file's own assertion on the constellation apply fires at the first apply

Equalizer rows from outside the draw
------------------------------------

.. list-table::
   :header-rows: 1

   * - row
     - line
     - fault
     - test
     - result
   * - m33
     - ``gdf_dfe.sv`` 401, reset value of ``o_g``
     - ``'0`` to ``'1``
     - ``regs_reset``
     - killed: ``GAIN`` reads 0x0000FFFF in the first cycle after the hard and after the soft reset, where it must read zero until the first decision
   * - m34
     - ``gdf_dfe.sv`` 400, reset value of ``o_cm1``
     - ``'0`` to ``'1``
     - ``regs_reset``
     - killed: ``GAIN`` reads 0xFFFF0000 in the first cycle after the hard and after the soft reset

Survivors of the equalizer
--------------------------

Rows m26 and m27 survived ``dfe_random``, because no pass of the equalizer can start before the first residual after reset, and that residual clears what they change.
At the ports of ``gdf_dfe`` they are equivalent, but eqy at that level splits the unit into about 8,400 partitions, far too many for the mutant run.
At the ports of the FFE and FBF parts they are not, so ``dfe_parts_reset`` runs both parts alone with a clearing pass in the first cycle after reset and catches both.

.. list-table::
   :header-rows: 1

   * - row
     - line
     - fault
     - test
     - result
   * - m26
     - ``gdf_dfe_ffe.sv`` 82, reset value of ``rd_valid_r``
     - ``1'b0`` to ``1'b1``
     - ``dfe_parts_reset``
     - killed: the FFE's assertion that the accumulator is seeded once a pass fires at the first issue
   * - m27
     - ``gdf_dfe_fbf.sv`` 192, reset value of ``o_sat_coef``
     - ``1'b0`` to ``1'b1``
     - ``dfe_parts_reset``
     - killed: a saturation pulse in the first cycle after reset

Survivor of the gain control
----------------------------

Row m31 (``gdf_agc_norm.sv`` 50) resets ``s1_valid_r`` high, so one spurious sample enters the power pipeline after every reset.
Its magnitude is the zero of reset, and the power average it reaches is zero after reset as well, so the average rounds back to zero and the ports never differ.
No test can kill it, and eqy did not prove it. Its partitions start unmatched registers at arbitrary values, while the equivalence holds only in states reachable from a reset, and one partition with every register of the unit (about 1,100 flops) did not finish in 45 minutes.

We prove it with a miter instead (``dv/mutants/equiv/m31_miter.sv``).
The unit and a copy with the row applied share their inputs, and the solver holds reset in the first cycle and leaves it free afterwards, so every later reset is covered as well.
The outputs must be equal in every cycle.
A counter of cycles since reset, saturating at 7, lets the miter also assert that every register of the two copies is equal from the fourth cycle after reset, when the spurious valid has left the pipeline.
That state equality is the inductive invariant, because the power average could otherwise differ for long stretches with equal outputs.
k-induction at depth 6 with bitwuzla closes it in 3 to 5 minutes on the loaded machine (106 to 116 processor seconds).
A copy with ``s1_latch_r`` reset high instead gives a counterexample at step 5, so the miter does see a real difference.

Results
-------

``make mutants`` with two rows at a time, after ``dfe_parts_reset`` was added, passed all 30 rows in about an hour on the shared machine.
29 rows were killed by their tests.
m08 survived ``tlm_ted`` and is waived, and its eqy proof passed in the same run.
m31 was added later and survives ``tlm_agc``. It is the second waiver, and ``make mutant-m31`` passes on its miter proof.
Every catching test passed on the unchanged RTL first.
In the CI run on the release RTL (``.ci/run``, commit 5463f85) all 30 rows ran, 28 were killed, and m08 and m31 survived with their proofs passing.
In the CI run on commit 7d0d539 all 32 rows ran, 30 were killed, m33 and m34 among them, and m08 and m31 survived with their proofs passing.
