Mutation testing
================

The mutation run plants one-line faults in a copy of the RTL and checks that
the test named for each fault fails. The faults are deliberate test bugs. They
are never switches in the product, and the RTL in the repository is never
changed to make one of them visible.

Draw
----

``dv/mutants/draw.sh`` draws the lines. It lists every candidate line of the
units' RTL (``rtl/**/*.sv`` without the package files and the wrappers in
``rtl/lib``), read from the committed tree. Comments, declarations, port lists,
port connections, ``for`` headers, reset conditions, system tasks and the
lines of assertion macros are not candidates. A line is a candidate only when
at least one operator of the list below changes it.

Each candidate is classed as control or datapath. A line is control when it
holds an ``if`` or ``case`` condition, updates a counter from its own value,
assigns a one-bit constant, or names a control signal (state, valid, ready,
enable, count, flag, pending, flush, hold, strobe, mode, swap and similar).
Every other line is datapath.

The script draws 15 lines of each class with ``shuf``, whose random source is
an AES-CTR stream keyed by the committed seed in ``dv/mutants/seed``, so the
draw is reproducible. For each line it picks one operator among those that
apply, again with ``shuf`` on a stream keyed by the file and line, and applies
it to the first matching token. A later draw only tops each class up to 15. It
appends rows, never rewrites one, and never draws a line that is already in
the table or in ``dv/mutants/removed.tsv``.

Operators
---------

.. list-table::
   :header-rows: 1

   * - operator
     - change
   * - ``eq_to_ne``, ``ne_to_eq``
     - ``==`` and ``!=`` exchanged
   * - ``lt_to_le``, ``gt_to_ge``, ``ge_to_gt``
     - ``<`` to ``<=``, ``>`` to ``>=``, ``>=`` to ``>``
   * - ``add_to_sub``, ``sub_to_add``
     - ``+`` and ``-`` exchanged
   * - ``and_to_or``, ``or_to_and``
     - ``&`` and ``|`` exchanged
   * - ``land_to_lor``, ``lor_to_land``
     - ``&&`` and ``||`` exchanged
   * - ``xor_to_or``
     - ``^`` to ``|``
   * - ``ashr_to_shr``
     - ``>>>`` to ``>>``
   * - ``shift_swap``
     - ``<<`` and ``>>`` exchanged
   * - ``not_dropped``
     - a ``!`` or ``~`` removed
   * - ``if_inverted``
     - ``if (c)`` to ``if (!(c))``
   * - ``const_plus_one``
     - a sized literal, or an unsized number outside a bit select, plus one
   * - ``index_shifted``
     - a constant bit index ``[n]`` to ``[n ^ 1]``
   * - ``reset_flipped``
     - ``'0`` and ``'1``, ``1'b0`` and ``1'b1`` exchanged

Binary operators are matched only where Verible places spaces around them, so
a part-select such as ``[W-1:0]`` is never changed by ``sub_to_add``.

Table
-----

``dv/mutants/mutants.tsv`` holds one row per mutant. It was committed before
the first run. A row leaves it only when its mutant does not build or its line
is gone, and then moves to ``dv/mutants/removed.tsv`` with the reason.

.. list-table::
   :header-rows: 1

   * - column
     - content
   * - ``id``
     - ``m01`` upwards, never reused
   * - ``file``, ``line``
     - the line in the committed tree at the time of the draw
   * - ``kind``
     - ``control`` or ``datapath``
   * - ``operator``
     - the operator applied
   * - ``old``, ``new``
     - the line without its indentation, before and after
   * - ``test``
     - the catching test as ``suite/label``, with the label of
       ``dv/run_tests.py``, or ``eqy/<module>`` for a mutant proved
       equivalent
   * - ``waiver``
     - empty, or the reason a survivor is accepted

The catching test is taken from the unit's own testbench where there is one
(``preeq``, ``nco_interp`` for ``nrc_nco`` and ``nrc_interp``, ``detector``
for the Viterbi and SOVA modules, ``outbuf``, and ``apb`` for the APB bridge,
receiver and register banks). The other units (front end, timing loop,
post-equalizer, framer, beam) get a top-level test from ``dv/top/tests.txt``.
The draw names a default test for each file. A row whose default test fails
on the unmutated design, or lets the mutant survive, is given another test
that passes unmutated and fails with the mutant, and a new test is written
where none exists.

Run
---

``make mutants`` runs ``dv/mutants/run.py`` on every row of the table. For
each row it copies ``rtl/``, ``dv/`` and ``sw/`` into
``build/mutants/<id>/``, replaces the line in the copy, builds the catching
test's testbench there once and runs that test alone. Each catching suite is
also built from an unmutated copy, which runs every catching test of the
suite, so a test that fails unmutated kills nothing and its rows are
reported as not run.

The line is found by its old text, because the RTL keeps changing after the
draw. A row is applied on the line whose text, without indentation, equals
``old``. Where several lines match, the one nearest to the drawn line number
is taken. A row whose text is missing, or equally near on two lines, is
reported as ``line gone`` and fails the run.

Every copy is built without coverage and with ``-O0`` for the C++ compiler.
A top-level build then takes about a quarter of the compile time of the
optimized build and its tests run about half as fast, which is the cheaper
trade for a build that runs one test. The copies are built and run as many at
a time as there are cores, top-level rows first, each build with one compile
job. A mutant that stops the design from making progress is ended by the
testbench's own cycle watchdog, which counts as a kill. The wall-clock limit
of 900 s per test is a safeguard only.

.. list-table::
   :header-rows: 1

   * - status
     - meaning
   * - ``killed``
     - the test failed with ``%Error`` or ``%Fatal`` (a check, an assertion
       or the cycle watchdog)
   * - ``survived``
     - the test passed
   * - ``does not build``
     - Verilator rejected the copy, and the row must leave the table
   * - ``line gone``
     - the old text is no longer found, and the row must leave the table
   * - ``timeout``, ``unclear``, ``not run``
     - no verdict, and the run fails

A row whose test is ``eqy/<module>`` is not simulated. Its copy is compared
with the unmutated RTL by eqy, with ``<module>`` as the top of both designs
read through ``read_slang`` and the ``sat`` strategy on every partition. The
row is ``equivalent`` when eqy proves the designs equivalent, and open
otherwise.

A build error or a wall-clock time-out is never counted as a kill. Results go
to ``build/mutants/results.tsv`` and never into the table. The run fails
unless every row is killed, proved equivalent or a waived survivor.

Results
-------

The results below were measured with ``python3 dv/mutants/run.py --suite
preeq --suite nco_interp --suite detector --suite outbuf --suite apb``, which
is what ``make mutants`` runs. The ``apb`` suite passed in full only after that
run and has since joined the CI set. The rows with top-level tests were not
run.

.. list-table::
   :header-rows: 1

   * - id
     - unit
     - kind
     - catching test
     - result
   * - m03
     - ``nrc_sova_memory``
     - control
     - ``detector/pr3443_run3_mixed_noisy``
     - killed
   * - m07
     - ``nrc_preeq_ctrl``
     - control
     - ``preeq/swap_traffic``
     - killed
   * - m08
     - ``nrc_outbuf``
     - control
     - ``outbuf/overflow``
     - killed
   * - m09
     - ``nrc_viterbi_acs``
     - control
     - ``detector/pr3443_run3_mixed_noisy``
     - killed
   * - m20
     - ``nrc_interp``
     - datapath
     - ``nco_interp/random_mode-0``
     - killed
   * - m21
     - ``nrc_preeq``
     - datapath
     - ``preeq/reset_traffic``
     - killed
   * - m26
     - ``nrc_interp``
     - datapath
     - ``nco_interp/random_mode-0``
     - killed
   * - m30
     - ``nrc_sova_output``
     - datapath
     - ``detector/burst_latency``
     - killed
   * - m10
     - ``nrc_regbank``
     - control
     - ``apb/first_access_fast``
     - killed
   * - m13
     - ``nrc_apb_bridge``
     - control
     - ``apb/rw_random_near``
     - killed
   * - m12
     - ``nrc_apb_receiver``
     - control
     - ``apb/long_core_reset_fast``
     - killed
   * - m22
     - ``nrc_apb_bridge``
     - datapath
     - ``apb/first_access_fast``
     - killed

All twelve rows are killed. The 18 rows of the front end, timing loop,
post-equalizer and framer wait for the top-level tests.

The two ``apb`` rows m12 and m22 survived the first run and were measured
again with ``python3 dv/mutants/run.py --suite apb`` after the ``apb``
testbench gained the checks below. Neither is waived.

.. list-table::
   :header-rows: 1

   * - id
     - fault
     - check that kills it
   * - m12
     - the settle counter of ``nrc_apb_receiver`` resets to ``'1``, so the
       core-in-reset level stays low during a core reset and the receiver
       acts on the reset value of the request synchronizer
     - the APB master fails an access that is still pending more than 7
       ``pclk_i`` cycles after the later of the core reset assertion and the
       start of its access phase while the reset is held. Before this check
       ``apb/long_core_reset_fast`` ran for minutes without ending such an
       access and was stopped, and ``apb/core_reset_fast`` passed
   * - m22
     - ``prdata_q`` of ``nrc_apb_bridge`` resets to all ones, so
       ``prdata_o`` is not low during a bus reset
     - ``pready_o``, ``pslverr_o``, ``prdata_o`` and ``irq_o`` are checked to
       be low at every falling ``pclk_i`` edge of a bus reset, and
       ``pslverr_o`` and ``prdata_o`` to be zero whenever ``pready_o`` is low
