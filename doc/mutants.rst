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

Files given after the count limit a draw to their lines, and the count then
applies to the rows of those files only. The rows m31 to m38 of the canceller
were drawn this way, after the first 30 had run::

   dv/mutants/draw.sh 4 rtl/detect/nrc_xtc.sv rtl/top/nrc_rdc4.sv

``nrc_rdc4.sv`` gives no candidate, because it holds only declarations and
port connections, so all eight rows are in ``nrc_xtc``.

A file can also be given as ``file:ranges``, where the ranges are line numbers
of the committed tree or ``first-last`` pairs, separated by commas. Only the
candidates on those lines are drawn, and the count then applies to the rows
whose old text stands on one of them. Rows of a file given without ranges are
counted by file, as before. The rows m39 to m44 on the lock entry, lock exit,
off-grid test and gain choice of the timing loop were drawn this way, after
the first 38 had run::

   dv/mutants/draw.sh 3 rtl/timing/nrc_timing.sv:209,225-226,245-247,260-261,344-371,380-383,428,436,456-457

The ranges hold the ``TRACK`` decode (line 209), the gain choice (225 and
226), the three thresholds, the entry and exit flags of the first loop-filter
stage, the ceiling, pass, entry and counter logic, the ``ACQUIRE`` and
``TRACK`` transitions, and the off-grid test and count of the frequency
detector. The two lines of the gain choice are selects on ``phase_lock`` that
no operator changes, so they give no candidate. The row m24, on the reset of
the grid registers, is outside the ranges and does not count.

The timing loop was later split into ``nrc_timing``, ``nrc_timing_fd``,
``nrc_timing_lock`` and ``nrc_timing_avg``. The rows m39 to m44 moved with
their lines, and the table gives the new file and line of each. The entry
flag of m40 is now the port ``entry_pass_i``, and the formatter dropped an
aligning space from the line of m43, so the old and new text of these two rows
were changed to match. The entry test of m40 later became the local
``lock_pass``, which also fails a phase update made at the window edge, and the
row's text and line were changed to match again (killed by
``timing/random_mode-0`` after the change). The operators are the same.

The rows m45 to m52 were drawn over the head frequency unit and the lines of
the timing loop that serve it, after the first 44 had run::

   dv/mutants/draw.sh 4 rtl/shared/nrc_head_freq.sv rtl/timing/nrc_timing.sv:339-348,351-352,359-361,366,370-371,382-383,398,414 rtl/timing/nrc_timing_lock.sv:54-65,81-127,157-158,166,180,184

The ranges of ``nrc_timing`` hold the window clamp and its flags (339 to
348, 351 and 352), the pull-in range test of the shared value (359 to 361),
the return, load and follow arms of the integrator (366, 370 and 371), the
edge flag (382 and 383), the restart of the slow average (398) and the
``pull_in`` flag to the unit (414). Those of ``nrc_timing_lock`` hold the
orders of the unit and the kept return (54 to 65), the settle test (81 to
127), the settled entry to ``TRACK`` (157 and 158), the counter clear on a
return (166) and the exits from ``PULL_IN`` (180 and 184).

The rows m53 to m60 were drawn over the phasor pull-in of the head frequency,
after the run-length share pipeline of ``nrc_head_freq`` had been replaced and
m49 had moved to ``dv/mutants/removed.tsv``::

   dv/mutants/draw.sh 4 rtl/timing/nrc_timing_phasor.sv rtl/shared/nrc_phasor_angle.sv rtl/shared/nrc_head_freq.sv:204-387,461-463

The ranges of ``nrc_head_freq`` hold the shot logic with its start, count and
shot number (204 to 289), the shot sum (291 to 341), the move of S with its
range tests (361 to 387) and the provisional H taken from the last move (461
to 463). The older rows m47 and m50 of the unit lie outside them and do not
count. The draw gave four rows in ``nrc_timing_phasor``, two in
``nrc_phasor_angle`` and none in the ranges of ``nrc_head_freq``.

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
       ``dv/run_tests.py``, a proof as ``formal/<proof>`` (or
       ``formal/<proof>:<task>``), or ``eqy/<module>`` or ``miter/<module>``
       for a mutant proved equivalent
   * - ``waiver``
     - empty, or the reason a survivor is accepted

The catching test is taken from the unit's own testbench where there is one
(``preeq``, ``nco_interp`` for ``nrc_nco`` and ``nrc_interp``, ``timing`` for
``nrc_timing``, ``detector`` for the Viterbi and SOVA modules, ``outbuf``, and
``apb`` for the APB bridge, receiver and register banks). The other units
(front end, post-equalizer, framer, beam) get a top-level test from
``dv/top/tests.txt``. The draw names ``timing/random_mode-0`` for
``nrc_timing`` since the rows m39 to m44; m24 was drawn with a top-level
test.
The rows of ``nrc_xtc`` get a test of ``dv/top4/tests.txt``, which replays
every beam in the bit-true model, and the draw names ``xtc_subtract_on`` for
them. A canceller fault that no top-level test reaches is given a test of the
canceller's unit testbench, which compares every output of ``nrc_xtc`` with
the bit-true canceller in every cycle.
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
trade for a build that runs one test. Verilator writes one object per output
file (``--output-groups 0``). The top-level copies run in a pool of their
own and the other copies in a second pool, each with as many copies at a time
as there are cores. Each pool starts its unmutated copies first. The
unmutated top-level copy is built with a compile job per core and runs its
catching tests side by side, because it holds up every top-level mutant.
Every other copy is built with one compile job.

The top-level testbenches are verilated without Verilator's gate pass, which
took over 400 s of a verilation on the initial block that holds every test. A
mutated copy is verilated at once, which takes about 20 s of one core and 800 MB
for the top-level testbench, and then waits for the unmutated build of its
suite. It takes over the objects of every output file that came out
identical, so that make compiles only the files that the mutated line changed
(one and three of about 70 for m02 and m06). Nothing is taken over when a
generated header differs. A mutant that stops the design from making progress
is ended by the testbench's own cycle watchdog, which counts as a kill. The
limit of 3,600 s of CPU time on each process of a test or proof is a safeguard
only. It is set on CPU time and not on wall time, so that a loaded machine
never reaches it.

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
   * - ``equivalent``
     - eqy or the sequential miter proved the mutated module equivalent to
       the unmutated one
   * - ``timeout``, ``unclear``, ``not run``
     - no verdict, and the run fails

A row whose test is ``eqy/<module>`` is not simulated. Its copy is compared
with the unmutated RTL by eqy, with ``<module>`` as the top of both designs
read through ``read_slang`` from the file list of ``nrc_rdc4``, which holds
every unit, and the ``sat`` strategy on every partition. The
row is ``equivalent`` when eqy proves the designs equivalent, and open
otherwise.

A row whose test is ``miter/<module>`` is not simulated either. Its copy of
the module is renamed ``<module>_mutant`` and placed beside the unmutated
module in the harness ``dv/mutants/miter/<module>_miter.sv``, which drives
both from the same free inputs and asserts in every cycle that every output is
equal. The harness also asserts invariants that relate the registers of the
two copies, so that the proof closes by induction of depth 1 (SymbiYosys,
``smtbmc`` with bitwuzla). The row number is passed to the harness, which
selects the invariants that the fault needs. The row is ``equivalent`` when
the proof passes. A failed base case is reported as ``survived``. A failed
induction step is reported as ``unclear`` and leaves the row open, because
its trace need not start from a reachable state.

The harness of ``nrc_xtc`` is built with ``TAPS = 3``, as the other proofs of
the canceller are. It follows the input rules of the canceller proofs, reset
in the first cycle and free inputs after it, in the following form. The reset
input of both copies is tied off and every register starts at zero, which is
the reset value of every reset register of ``nrc_xtc`` and ``nrc_interp``.
This is needed because the reset multiplexer that ``async2sync`` places after
each register hides the equality of the two copies from the solver, and the
induction step then did not finish within ten minutes. Zero is also taken as the
power-up value of the interpolator stages, which have no reset. The pairing
store, a memory without reset, starts with the same free contents in both
copies.

A row whose test is ``formal/<proof>`` runs that proof of ``dv/formal`` on
its copy with SymbiYosys. The row is killed when the proof fails in its base
case, which is a trace from reset. A pass leaves it ``survived``, and an
induction step that fails alone leaves it ``unclear``, because its trace need
not start from a reachable state. The unmutated copy runs every proof named
in the table in the same way, and a proof that does not pass there kills
nothing.

The miter of ``nrc_timing_phasor``
(``dv/mutants/miter/nrc_timing_phasor_miter.sv``) differs from that of the
canceller in its reset. Its row changes a reset value, so both copies share a
reset input that is asserted in the first cycle, and the copies are compared
from the second cycle on. The registers of the product pipeline have no reset
and start from the same free values in both copies. The shot fields are
assumed within the range that ``nrc_head_freq`` gives a beam. A unit without
a file list of its own in ``rtl/detect`` is read from the file list of
``nrc_rdc4``, and ``TAPS`` is set only for the canceller.

A build error or a stop at the CPU-time limit is never counted as a kill. Results go
to ``build/mutants/results.tsv`` and never into the table. The run fails
unless every row is killed, proved equivalent, a waived survivor or listed as
``mutants/<id>`` with its reason in ``dv/known_failures.txt``, which is how an
open row is carried in the known-issues list.

Results
-------

Every row was run with ``dv/mutants/run.py`` on the tree of this table. The
unit rows were run before and are unchanged. A top-level row was first run
against the default test of the draw. Rows that survived it, or whose default
test fails unmutated, were run again with the test now in the table. The rows
m04, m06, m11, m18, m19 and m25 are killed by those. The tests
``offtrack_mute``, ``framer_clear``, ``framer_clear_sweep``,
``dropout_loss_limit``, ``centre_step`` and ``dropout_low_centre`` of
``dv/top`` and ``posteq_loop_flush`` of ``dv/unit/detector`` were written for
them. ``dropout_sync``, ``mode_change`` and ``framer_clear_sweep`` also run
with ``+compare=0``, so that their directed checks count while their bit-true
replay is a known failure.

.. list-table::
   :header-rows: 1

   * - id
     - unit
     - kind
     - catching test
     - result
   * - m01
     - ``nrc_posteq``
     - control
     - ``eqy/nrc_posteq``
     - equivalent
   * - m02
     - ``nrc_framer``
     - control
     - ``top/read_4x``
     - killed
   * - m03
     - ``nrc_sova_memory``
     - control
     - ``detector/pr3443_run3_mixed_noisy``
     - killed
   * - m04
     - ``nrc_framer``
     - control
     - ``top/framer_clear``
     - killed
   * - m05
     - ``nrc_framer``
     - control
     - ``top/dropout_mark_end``
     - killed
   * - m06
     - ``nrc_framer``
     - control
     - ``top/slip_late``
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
   * - m10
     - ``nrc_regbank``
     - control
     - ``apb/first_access_fast``
     - killed
   * - m11
     - ``nrc_posteq``
     - control
     - ``detector/posteq_loop_flush``
     - killed
   * - m12
     - ``nrc_apb_receiver``
     - control
     - ``apb/long_core_reset_fast``
     - killed
   * - m13
     - ``nrc_apb_bridge``
     - control
     - ``apb/rw_random_near``
     - killed
   * - m14
     - ``nrc_framer``
     - control
     - ``top/read_4x``
     - killed
   * - m15
     - ``nrc_framer``
     - control
     - ``top/dropout_loss_limit``
     - killed
   * - m16
     - ``nrc_posteq``
     - datapath
     - ``detector/posteq_loop_mixed``
     - survived, waived
   * - m17
     - ``nrc_fe_ctrl``
     - datapath
     - ``top/centre_step``
     - killed
   * - m18
     - ``nrc_framer``
     - datapath
     - ``top/framer_clear_sweep_compare-0``
     - killed
   * - m19
     - ``nrc_posteq``
     - datapath
     - ``detector/posteq_loop_mixed``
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
   * - m22
     - ``nrc_apb_bridge``
     - datapath
     - ``apb/first_access_fast``
     - killed
   * - m23
     - ``nrc_framer``
     - datapath
     - ``top/read_4x``
     - killed
   * - m24
     - ``nrc_timing``
     - datapath
     - ``timing/first_word_mode-0``
     - killed
   * - m25
     - ``nrc_posteq``
     - datapath
     - ``detector/posteq_loop_mixed``
     - killed
   * - m26
     - ``nrc_interp``
     - datapath
     - ``nco_interp/random_mode-0``
     - killed
   * - m27
     - ``nrc_fe_env``
     - datapath
     - ``top/dropout_low_centre``
     - killed
   * - m28
     - ``nrc_fe_loop``
     - datapath
     - ``top/acq_plus2``
     - killed
   * - m29
     - ``nrc_posteq``
     - datapath
     - ``detector/posteq_loop_flush``
     - survived, waived
   * - m30
     - ``nrc_sova_output``
     - datapath
     - ``detector/burst_latency``
     - killed

On the merged design ``dropout_loss_limit`` and ``dropout_low_centre`` pass
unmutated, so m15 and m27 are killed by them, and m17 is killed by
``centre_step``. The row m05 (the excused-miss span of ``nrc_framer`` cut by
twice the window) survives ``dropout_loss_limit``, whose missed mark still
falls inside the shortened span. It is killed by ``dropout_mark_end``, which
ends the defect flag within the last two windows of the span that excuses a
damaged mark. The rows m04, m05, m10, m12,
m13, m15, m18 and m22 were run again after their catching tests were
corrected, ``FRAME_CTRL`` being held while the beam runs and the front-end
reset values having changed. The row m24 survived ``timing_latency_4x``,
because the lanes of a beam are zero in the first cycle after reset, and is
killed by ``first_word_mode-0`` of the timing loop's unit testbench, which
places a crossing in that cycle with random remainders. The run stops on the
assertion of ``nrc_timing`` that keeps the phase error inside half a period,
at cycle 354. Of the 30 rows, 27 are
killed, one is proved equivalent and two are waived, and none is open. The
last ``make mutants`` of ``.ci/run`` in a clean clone ran all 30 rows with this
result.

Canceller rows
~~~~~~~~~~~~~~

The rows m31 to m38 were run with ``dv/mutants/run.py`` on the tree of this
table, first all against ``top4/xtc_subtract_on``, the default test of the
draw, which passes unmutated. It killed m33 and m38. Both are also killed by
``top4/stream4``, which runs a quarter of the bits with the canceller off, so
that test is now in the table. The rows m32 and m36 survive
both tests and are proved equivalent by the sequential miter described under
Run. The other rows survived ``xtc_subtract_on`` and were given the tests
below.

.. list-table::
   :header-rows: 1

   * - id
     - kind
     - fault
     - catching test
     - result
   * - m31
     - control
     - the delayed mode of the beam's own strobes stays at 4x
     - ``xtc/model_own_mode-1``
     - killed
   * - m32
     - control
     - filter stage 1 loads on every strobe or full main delay
     - ``miter/nrc_xtc``
     - equivalent
   * - m33
     - control
     - the negative first term of the error level is taken when the two
       bits differ and dropped when both are zero
     - ``xtc/model_skew0--8_skew1-8``
     - killed
   * - m34
     - control
     - the first term of a five-tap level pairs the wrong decisions
     - ``xtc/model_mu-6_leak-0_five_tap-1``
     - killed
   * - m35
     - datapath
     - skew clamp at the lower bound taken with ``<=``
     - ``miter/nrc_xtc``
     - equivalent
   * - m36
     - datapath
     - a neighbour leaf is all ones in place of zero with subtraction off
     - ``miter/nrc_xtc``
     - equivalent
   * - m37
     - datapath
     - the decision history resets to all ones
     - ``xtc/model_subtract-0_adapt-0``
     - killed
   * - m38
     - datapath
     - the final adder takes the second half of the tree twice
     - ``xtc/model_skew0--8_skew1-8``
     - killed

In m31 the delayed mode that the canceller compares with each neighbour's
mode stays at its reset value of 4x. At 8x every neighbour then seems to be in
the other mode, its references are cleared and its taps never learn, while
every 4x test lets the row survive. ``xtalk_acq_8x_minus2_26db`` switches the cancellers on at
the end of its calibration run at 8x, and its bit-true replay fails at beat 10
of beam 0 (LLR 10 where the model gives 11). Since the head frequency unit was
merged, the calibration sequencer of that test turns aiding on and the test
fails unmutated (``CAL_STATUS`` 0x0F06, every ``CAL_RESULT`` 0x40), so the
row now names ``xtc/model_own_mode-1`` of the canceller's unit testbench,
which passes unmutated and fails m31 in 38 s with the taps never moving at
8x. The row m34 changes the level
only under a five-tap target, which no test of ``dv/top4`` sets. The row m37
changes a reset value that ``nrc_beam`` never lets the canceller read, because
the datapath flush that holds every beam from reset until its enable also
clears the decision history. Both are therefore caught in the canceller's unit
testbench, which compares each output with the bit-true canceller in every
cycle and leaves reset without a flush. There m34 gives 20,157 mismatches and
m37 three, in the first three errors after reset.

Of the eight rows, five are killed and three are proved equivalent. A run of
the eight rows alone with the tests of the table at that time
(``dv/mutants/run.py --jobs 3``, beside other work on the 8-core machine)
took 619 s, with both unmutated copies and the eqy proof of m35 (300 s). The
rows m32 and m36, then run against ``top4/stream4`` and waived, survived it
and were left unknown by eqy, because eqy pairs the registers of the two
designs by name and the registers that each row changes (``term_q`` for m36,
the filter's stage 1 for m32) differ in cycles in which they are not read.
Both are now proved by the sequential miter, in 19 s and 21 s with
``dv/mutants/run.py --id m32 --id m36``. The table then holds two waived rows
(m16 and m29), which is the limit in the requirements.

The invariants of the miter for the canceller rows are listed below. All
other registers are asserted equal in the two copies.

.. list-table::
   :header-rows: 1

   * - row
     - registers
     - invariant
   * - m32
     - ``filter_defect_q[1]``, ``main_sample_q[1]``, ``subtract_q[1]``,
       ``carry_q[1]``
     - equal while ``filter_valid_q[1]`` is set
   * - m36
     - ``term_q``, ``pair_sum_q``, ``quad_sum_q``, ``octet_sum_q``,
       ``filter_sum_q``
     - each stage either equal, or holding a sample taken with subtraction
       off, where the unmutated stage holds only the main sample in its first
       entry (low 14 bits zero, within 8 bits after the shift) and zero in
       the others, and each entry of the mutated stage is lower by the
       number of neighbour leaves it sums

As a check of the harness, the killed rows m33 and m38 and the row m36 with
the invariants of an ordinary row all fail the induction step.

Lock rows
~~~~~~~~~

The rows m39 to m44 were run with ``dv/mutants/run.py`` on the tree of this
table, first all against ``timing/random_mode-0``, the default test of the
draw, which passes unmutated. It killed m39, m40 and m42. The rows m41, m43
and m44 survived it and are killed by ``timing/grid_edge_mode-0``, which was
written for them.

.. list-table::
   :header-rows: 1

   * - id
     - kind
     - fault
     - catching test
     - result
   * - m39
     - control
     - a failing error takes 2 off a counter of 2 or less, which wraps, and
       clears a higher one
     - ``timing/random_mode-0``
     - killed
   * - m40
     - control
     - every update in ``ACQUIRE`` enters ``TRACK``
     - ``timing/random_mode-0``
     - killed
   * - m41
     - control
     - the off-grid count takes the flag of the cycle alone, except at the
       window close, where it counts up
     - ``timing/grid_edge_mode-0``
     - killed
   * - m42
     - datapath
     - a clean window may hold off-grid residuals up to a quarter of the
       used ones instead of a half
     - ``timing/random_mode-0``
     - killed
   * - m43
     - datapath
     - the off-grid threshold is one NCO LSB higher
     - ``timing/grid_edge_mode-0``
     - killed
   * - m44
     - datapath
     - a residual equal to ``+T_grid`` counts as on the grid
     - ``timing/grid_edge_mode-0``
     - killed

The timing unit testbench compares every output with the bit-true timing
model in every cycle. The row m39 stops on the assertion of ``nrc_timing``
that caps a rising counter at its ceiling (simulation time 375), m40 on a
mismatch of ``status_o.phase_lock`` with the model (cycle 35), and m42 on
17,612 failed checks of the outputs.

The rows m43 and m44 change the off-grid test only for a residual exactly on
``+T_grid`` or ``-T_grid``, which the random read-back almost never gives, and
m41 matters only for a window with a clean crossing count and more than half
of its residuals off the grid. ``grid_edge`` sets the remainder in every
cycle, so that the residuals of each crossing direction alternate between
exactly ``+d`` and ``-d`` in runs of four bits, with a random ``fd_grid_thr``
and ``fd_win_shift`` of 4 to 6. In every second episode ``d`` is ``T_grid``,
every residual is off the grid, and the loop must stay in ``PULL_IN``. In the
other episodes ``d`` is one LSB less, no residual is off the grid, and the loop
must reach ``ACQUIRE``. The script of the test fails unless the model takes at
least four residuals on each edge in every episode and locks in every episode
inside the grid. Each of the three rows declares frequency lock in the first
episode, which lies off the grid, at cycle 516, and fails with 18,324 failed
checks.

Each row builds a copy of the timing unit testbench and runs one test of 2 to
3 s. In the run of the six rows alone (``dv/mutants/run.py --id m39 ... --id
m44 --jobs 2``, with a load average above 30 on the shared 8-core machine), a
row took 24 to 34 s from the end of the unmutated build, and the unmutated
timing copy took 22 s. ``make mutants`` adds these six copies, and the two new
catching tests to the unmutated timing copy.

The table then holds 44 rows, 22 in control logic and 22 in datapath. 38 are
killed, four are proved equivalent, two are waived (m16 and m29) and none is
open.

The equivalent rows and the waived rows:

.. list-table::
   :header-rows: 1

   * - id
     - fault
     - status
   * - m01
     - ``count_q`` of the error FIFO in ``nrc_posteq`` adds a one of
       ``PTR_W + 2`` bits in place of ``PTR_W + 1`` bits. The sum is cut to
       the width of ``count_q``, so the value is the same.
     - proved equivalent by eqy
   * - m16
     - ``error_partial_low_q`` of ``nrc_posteq`` resets to all ones. It is read into ``update_term_q``
       only when ``error_valid_q[3]`` is set, one cycle after ``error_valid_q[2]``
       has loaded it, and ``error_valid_q`` resets to zero, so the reset value is
       never read.
     - waived
   * - m29
     - ``snap_old_q`` of ``nrc_posteq`` resets to all ones. ``init_q`` resets
       to one, so the first cycle after reset loads ``coef_init``, and in that
       cycle ``acc_q`` takes ``coef_init`` ahead of a restore, so the reset
       value is never read.
     - waived
   * - m32
     - Stage 1 of the canceller's filter (``main_sample_q[1]``,
       ``subtract_q[1]``, ``filter_defect_q[1]``, ``carry_q[1]``) loads on
       every strobe and in every cycle with a full main delay. It is read only
       while ``filter_valid_q[1]`` is set, which is the cycle after a load made
       with a strobe and a full main delay, as in the design, so the extra
       loads are never read.
     - proved equivalent by the miter
   * - m35
     - The skew clamp of ``nrc_xtc`` compares the skew with the lower bound
       using ``<=``. At the bound itself both arms give the bound.
     - proved equivalent by the miter
   * - m36
     - With subtraction off, each of the ``2 * TAPS`` neighbour leaves of the
       adder tree holds -1 in place of 0. The sum is then ``2 * TAPS`` units
       low (at most 14) in the 14 fraction bits, and the rounding constant of 8,192 leaves every
       output sample and every stored sample unchanged.
     - proved equivalent by the miter
   * - m59
     - ``prev_y_q`` of ``nrc_timing_phasor`` resets to all ones. A product
       is formed only at a block end with ``cur_q`` set, and the block end
       that sets ``cur_q`` has already loaded ``prev_y_q`` from the last block
       sum, so the reset value never reaches a window sum.
     - proved equivalent by the miter

Head frequency rows
~~~~~~~~~~~~~~~~~~~

The rows m45 to m52 were run with ``dv/mutants/run.py --id <row> --jobs 1``
on the tree of this table. The rows of the timing loop were first run
against ``timing/random_mode-0``, the default test of the draw, which passes
unmutated. It killed m45 and m46. It leaves the head frequency inputs at 0,
so m48 and m52 survived it and are killed by the aided tests of the same
testbench, and m51 survived it and is killed by ``hold_timing``. The draw
named ``top/read_4x`` for ``nrc_head_freq``, which ``nrc_rdc1`` does not hold,
so its rows were given the head frequency proof instead. The row m49, on a
register of the run-length share pipeline of ``nrc_head_freq``, left the table
when the phasor pull-in replaced that pipeline.

.. list-table::
   :header-rows: 1

   * - id
     - kind
     - fault
     - catching test
     - result
   * - m45
     - control
     - a phase update is applied even with a clear, a return, a restart or
       a load
     - ``timing/random_mode-0``
     - killed
   * - m46
     - control
     - a beam in ``PULL_IN`` is loaded without aiding
     - ``timing/random_mode-0``
     - killed
   * - m47
     - control
     - a valid H is dropped when any beam is at the window edge or any
       confirmation ends
     - ``formal/head_freq``
     - killed
   * - m48
     - control
     - a beam is aided with ``aid`` or ``valid`` alone
     - ``timing/random_aid_mode-0``
     - killed
   * - m50
     - datapath
     - the aided frame count restarts at 255 instead of 0
     - ``formal/head_freq``
     - killed
   * - m51
     - datapath
     - a shared value exactly at the lower edge of the pull-in range is
       taken as outside it
     - ``formal/hold_timing``
     - killed
   * - m52
     - datapath
     - the lower window limit is taken only when the update is also above
       ``high``
     - ``timing/clamp_mode-0_offset-0.02``
     - killed

The row m45 stops on ``a_update_alone`` of ``nrc_timing`` and m46 on 117,465
mismatches with the bit-true timing model. In m48 a beam with a provisional
or confirmed H that the unit does not aid is clamped and loaded anyway, and
in m52 an update below the window passes the clamp. ``hold_timing`` fails
m51 on ``a_follow`` at step 2 of its base case, with ``hf_i.shared`` at
exactly ``-PULL_IN_RANGE``. The head frequency proof fails m47 on
``a_drop_confirmed`` and m50 on its frame count ``a_frames``, both in the
base case. The count that m50 corrupts reaches a drop only at the end of an
aided frame, at least 512 strobes later, so the frame count of the wrapper
is compared with the unit in every cycle.

A run of the eight rows alone (``dv/mutants/run.py --id m45 ... --id m52
--jobs 2``, at a load average of about 40 on the 8-core machine) gave the
results of the table. The unmutated copies took 6 s for the proofs and 20 s
for the timing build and its three tests, and each row took 1 to 18 s after
them.

Phasor rows
~~~~~~~~~~~

The rows m53 to m60 were run with ``dv/mutants/run.py`` on the tree of this
table. The draw named ``timing/random_mode-0`` for ``nrc_timing_phasor``, but
the timing unit testbench does not compare the phasor results, so those rows
were given ``top4/hf_phasor_4x_plus2``, whose bit-true replay covers the
phasor pull-in of every beam. The draw named ``top/read_4x`` for
``nrc_phasor_angle``, which ``nrc_rdc1`` does not hold, so its rows were
given ``head_freq/random_seed-5`` of the head frequency unit testbench, whose
reference steps the angle of every shot sum and the moved S.

.. list-table::
   :header-rows: 1

   * - id
     - kind
     - fault
     - catching test
     - result
   * - m53
     - control
     - a window of 2^w strobes ends one strobe late
     - ``top4/hf_phasor_4x_plus2``
     - killed
   * - m54
     - control
     - a clear leaves the angle unit busy
     - ``head_freq/random_seed-5``
     - killed
   * - m55
     - control
     - the strobe count of a window is cleared in every counted cycle
     - ``top4/hf_phasor_4x_plus2``
     - killed
   * - m56
     - control
     - a rotation with y at or above 0 adds the shifted x to y
     - ``head_freq/random_seed-5``
     - killed
   * - m57
     - datapath
     - the range check of the y block sum shifts without sign fill
     - ``top4/hf_phasor_4x_plus2``
     - killed
   * - m58
     - datapath
     - the real part of the result takes the window sum in every live cycle
     - ``top4/hf_phasor_4x_plus2``
     - killed
   * - m59
     - datapath
     - the last y block sum resets to all ones
     - ``miter/nrc_timing_phasor``
     - equivalent
   * - m60
     - datapath
     - the x block sum is shifted without sign fill
     - ``top4/hf_phasor_4x_plus2_block7``
     - killed

The rows m53 and m55 fail the bit-true replay of ``hf_phasor_4x_plus2``, m53
on beams 0 and 1 with 118 of 217 register reads wrong and m55 on every beam.
The row m57 stops on ``a_block_fits`` and m58 on ``a_result_zero_when_low``
of ``nrc_timing_phasor``. In ``random_seed-5`` the row m54 stops on
``a_move_after_gathering`` of ``nrc_head_freq`` at 99,000 ns, and m56 moves S
away from the reference from the first shot on (26 errors).

The row m59 survived ``hf_phasor_4x_plus2``. The miter proves it with these
invariants, every other register equal:

* until the first block end that loads ``prev_y_q`` after reset, ``cur_q``
  and every product stage flag are clear
* from that block end on, ``prev_y_q`` equals the unmutated register
* each later product register of the y sums equals the unmutated one or
  stands beside a clear flag of its stage

The first two are asserted in the reset cycle as well and not only from the
second cycle on. ``dv/mutants/run.py --id m59`` took 146 CPU seconds on the
shared 8-core machine at a load average of 21 to 25, where the same proof with
the earlier form of the first two, in which ``prev_y_q`` was equal or stood
beside a clear ``cur_q`` and first stage flag from the second cycle on, took
194. As a check of the harness, m58 fails its induction step.

The row m60 changes the x block sum only when the sign fill of the shift
reaches its top bit, which needs a block of 2^7 strobes. Every earlier phasor
test runs at the reset value of ``HF_PULL``, whose longest block is 2^6, so
m60 survived ``hf_phasor_4x_plus2``. ``hf_phasor_4x_plus2_block7`` was written
for it. It runs the same head with the block of shot 2 set to 7. The
unmutated run puts H at -163,218 NCO LSB at bit 853 and passes. With m60
H comes at -162,661 and the bit-true replay of beam 1 fails with 75 of 216
register reads wrong.

A run of the eight rows (``dv/mutants/run.py --jobs 2`` for the ``top4``
rows, ``--jobs 1`` for the others, at a load average of 4 to 8 on the 8-core
machine) gave the results of the table. The unmutated ``top4`` copy took
155 to 160 s with its test, each ``top4`` row 33 to 285 s, the unmutated head
frequency copy 17 s, each of its rows 6 to 10 s, and the miter of m59 144 s. ``make mutants`` was not
run on this tree. The table holds 59 rows, 30 in control logic and 29 in
datapath. 52 are killed, five are proved equivalent, two are waived (m16 and
m29) and none is open.

Catching tests chosen for run time
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every top-level row verilates the whole top-level testbench again, about 400 s
of one core, and its test then runs without optimization. The rows
below were moved to a unit testbench or a proof, which decides them as well
as the earlier test did, so that ``make mutants`` fits the CI time. Each was
run again with ``dv/mutants/run.py`` on its new test, and each new test passes
on the unmutated copy.

.. list-table::
   :header-rows: 1

   * - id
     - earlier test
     - test now
     - result and reason
   * - m31
     - ``top4/xtalk_acq_8x_minus2_26db``
     - ``xtc/model_own_mode-1``
     - Killed. The earlier test failed unmutated in the ``.ci/run`` of the
       merged tree (LLR 10 where the model gives 11 at beat 10 of beam 0), so
       the row was open. The unit test runs the beam and its neighbours at 8x,
       and the mutant stops on the check that the taps moved (0 moves).
   * - m33, m38
     - ``top4/stream4``
     - ``xtc/model_skew0--8_skew1-8``
     - Killed, with 20,161 and 20,195 mismatches of the outputs against the
       bit-true canceller, which the unit testbench compares in every cycle.
       Both rows were also killed by ``model_own_mode-1`` and
       ``model_skew_random-1_gaps-1``. No row is left on the suite ``top4``,
       so no unmutated ``top4`` copy is built.
   * - m35
     - ``eqy/nrc_xtc``
     - ``miter/nrc_xtc``
     - Proved equivalent by the miter with the invariants of an ordinary row
       (every register equal) in 24 s, where eqy took 966 s in the
       ``.ci/run`` of the merged tree. The killed row m38 fails the induction
       step of the same harness.
   * - m16, m29
     - ``top/read_4x``, ``top/dropout_sync_compare-0``
     - ``detector/posteq_loop_mixed``, ``detector/posteq_loop_flush``
     - Survived, and still waived. Each waiver rests on a reset value that the
       post-equalizer never reads, which holds in every testbench, and the
       detector testbench starts the post-equalizer loop from reset. Both rows
       also survived ``posteq_loop_burst`` and ``posteq_loop_rails``.
