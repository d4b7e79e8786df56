Mutation check
==============

The mutation check measures whether the unit tests notice a small fault in the RTL. Each mutant is a deliberate test bug: one line of one RTL file is changed in a copy of the repository, and the unit test that should notice the change is run on that copy. The design files are never changed, and no mutant exists as a switch in the product.

Draw
----

``scripts/mutants/draw.py`` draws the lines with ``shuf``, whose random source is a byte stream from a seeded generator, so the same commit and seed give the same rows. The lines come from the unit RTL (``rtl/lds_*.sv`` and ``rtl/lib/lds_*.sv``) as committed. Packages, the generated sine table, ``lds_top``, comments, blank lines, declarations, reset branches, generate conditions, functions that only size parameters and the macro branch of the RAM wrappers are not drawn. A line is a candidate only if one of the operators below applies to it.

Half of the rows are control lines and half are data-path lines. A line is a control line when it is the condition of an ``if`` or when the signal it assigns is named after a control function (valid, first, last, state, count, enable, commit, pending and the like). Within each class the draw takes one line per unit in turn, with the unit order drawn as well, so that the rows spread evenly across the units. The operator of each row is picked at random from those that apply to its line.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Operator
     - Change
   * - ``eq_ne``
     - ``==`` and ``!=`` are swapped.
   * - ``lt_le``
     - ``<`` and ``<=`` are swapped in a comparison.
   * - ``gt_ge``
     - ``>`` and ``>=`` are swapped.
   * - ``add_sub``
     - A binary ``+`` and ``-`` are swapped.
   * - ``and_or``
     - ``&&`` and ``||``, or a binary ``&`` and ``|``, are swapped.
   * - ``shift``
     - ``<<`` and ``>>`` are swapped, or ``>>>`` becomes ``>>``.
   * - ``invert``
     - The condition of an ``if`` is negated.
   * - ``drop_term``
     - The last ``&&`` term of a condition or assignment is removed.
   * - ``bit_const``
     - ``1'b1`` and ``1'b0`` are swapped.
   * - ``off_by_one``
     - A numeric constant is decreased by one, or a zero becomes one.

Indices inside square brackets are never mutated. The first draw took 30 rows. A later draw only adds rows (``--units`` names the units that join, and a new ``--seed`` gives a fresh order), and a row leaves the table only if it does not build or its line is gone.

Table
-----

``dv/mutants/table.tsv`` holds one row per mutant and states the commit each draw was taken from. The table was committed before the first run.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Column
     - Meaning
   * - ``id``
     - Mutant name, ``m01`` onwards.
   * - ``unit``, ``file``, ``line``
     - Unit and RTL line that is changed.
   * - ``class``
     - ``control`` or ``datapath``.
   * - ``operator``
     - One of the operators above.
   * - ``test``
     - Test folder that must kill the mutant. Every case of the folder is run.
   * - ``outcome``
     - Result of the last recorded run: ``killed``, ``survived`` or ``not built``.
   * - ``note``
     - Test that was added for a survivor, the proof of an equivalent mutant, or ``waived`` with its reason.
   * - ``old``, ``new``
     - Text of the line before and after the change, without indentation.

Shared modules in ``rtl/lib`` are checked by the cheapest unit test that instantiates them. A whole test folder is run because a case takes seconds, while the build of the mutated design takes about a minute.

Run
---

``scripts/mutants/run.sh`` takes one snapshot of ``rtl/`` and ``dv/``, from the work tree or from the commit named by ``REV``. For every row it copies the snapshot to ``build/mutants/<id>/``, checks that the old text is exactly on the given line, applies the change and runs the test there with ``dv/run_test.sh``. The test vectors do not depend on the RTL, so every test folder generates its vectors once and the copies use them. Rows run side by side, one per core.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Line printed
     - Outcome
   * - ``PASS mutant/<id>``
     - Killed. A case failed through a check, an assertion or the cycle watchdog of the testbench.
   * - ``FAIL mutant/<id>``
     - Survived. Every case passed.
   * - ``FAIL mutant/<id> (not built)``
     - The copy did not build, or a case or the row ran past its wall-clock limit (300 s per case, 900 s per row). A time-out is never counted as a kill.
   * - ``FAIL mutant/<id> (old text not found ...)``
     - The line has changed since the draw.

A survivor must get a new test case or be proved equivalent with eqy, and at most two rows may be waived, each with a reason in the ``note`` column. A waived row prints no PASS or FAIL line.

Results
-------

The full run with ``REV=HEAD`` at commit b558856 took 8 minutes 47 seconds on a shared 8-core host that other jobs held at a load of about 20. Row m25 left the table before that run because its line in ``lds_fsync.sv`` was rewritten, and m31 was drawn for lds_fsync in its place. That run killed 27 rows and left three survivors (m03, m07, m18). None of them is equivalent, because each changes a value that a unit chapter defines at the module ports, so each got a new check: the fsync testbench now compares ``foe_xin_hdr`` on every beat and has the case ``track_off``, and the slip testbench has the case ``tag_hold``. A run of those three rows (``scripts/mutants/run.sh m03 m07 m18``) killed all of them.

.. list-table::
   :header-rows: 1
   :widths: 40 20

   * - Outcome
     - Rows
   * - Killed
     - 30
   * - Survived
     - 0
   * - Not built
     - 0

No row is waived.
