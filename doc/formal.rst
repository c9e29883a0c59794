Formal proofs
=============

The SymbiYosys proofs cover the properties that simulation reaches least
easily: ordering and count of the detector output, the metric bound of the
Viterbi detector, the loop holds, progress of the output buffer and the APB
crossing, the reset rules of the APB crossing, the pass-through, latency
and tap rules of the crosstalk canceller, and the hold and detection latency
of a beam of ``nrc_rdc4`` through the canceller, progress of the timing loop
under the head frequency unit, and the rules by which the head frequency
changes. Each proof lives in its own
folder under ``dv/formal`` and holds a ``.sby`` file and a wrapper module. The
wrapper instantiates the unit, constrains its inputs with ``assume`` statements
taken from the input rules of the unit specification, and states the property
as immediate assertions on explicit state (counters, shadow registers and
reference models written in the wrapper). Yosys reads the RTL through
``read_slang`` with ``SYNTHESIS`` defined, so the concurrent assertions of the
RTL are not part of the proofs. They stay in the RTL and run in every Verilator
test.

The APB proofs include one harness file from ``dv/formal/apb_harness``, which
holds the APB master and its protocol rules, both reset synchronizers, the
crossing and the timing of the register bank. The file is included as text
rather than instantiated as a module, because a module instance changes the
signal order of the model, and ``abc pdr`` on ``apb_progress`` then ran more
than twice as long. The two detector proofs (``detect_latency`` and
``sova_run``) share the harness module in ``dv/formal/detect_harness``, which
holds the Viterbi detector, the SOVA unit and their input rules. These folders
have no ``.sby`` file, so ``make formal`` does not run them as proofs.

Running
-------

``make formal`` runs the proofs side by side, one per core, each under
``build/formal/<proof>``, and prints one line per proof with its result and run
time. The target fails when a
proof fails, ends with an error or ends undecided. A proof listed in
``dv/known_failures.txt`` as ``formal/<proof>`` may fail without failing the
target, but an error or an undecided end still fails it. Every process of a
proof is stopped at 1,800 s of CPU time (``FORMAL_CPU``), and a proof stopped
there ends with an error, never with a pass. The limit is on CPU time and not
on wall time, so that a loaded machine, where a proof gets a fraction of a
core, never reaches it.

Engines
~~~~~~~

``abc pdr`` gives an unbounded proof. ``smtbmc`` with ``mode prove`` gives an
unbounded proof by k-induction, where the depth is the induction length and
the base case is checked to the same depth. A proof that needs it carries
helper assertions, which are proved along with the property. A proof in
``mode bmc`` is bounded and holds only for the stated number of steps from
reset.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - proof
     - unit
     - property
   * - ``nco``
     - ``nrc_nco``
     - The remainder, strobe, ``mu`` and ``base`` match a reference NCO written
       from the timing specification in 40-bit arithmetic, for any ``freq_i``
       and any ``corr_i`` (the NCO applies the clamps itself). In every strobe
       cycle the sum is at least 0, so the next strobe never falls in the same
       word. The carry stays within [-0.5, 0] samples and the remainder below
       4.75 samples, so negative corrections never lose a strobe and the
       remainder never wraps.
   * - ``detect_latency``
     - ``nrc_viterbi``, ``nrc_sova``
     - For any strobe spacing and any flush, ``bit_o.valid`` is high exactly 2
       cycles after strobe k + L (L = 64) for every k and at no other time.
       The re-serializer is never read empty and never written full, and it
       never holds more bits than there are strobes still owed a bit.
   * - ``viterbi_bound``
     - reference ACS
     - On unbounded metrics, normalized after every step, no enabled metric
       exceeds the smallest by more than 3,968 (124 in units of 32). This is
       the bound of the detector specification, shown on a reference written
       from it at a reduced scale.
   * - ``viterbi_spread``
     - ``nrc_viterbi_acs``
     - One step of the RTL from any metric state whose enabled spread is at
       most 3,968 gives the exact minimum of every enabled state: the new
       metric is one of its enabled candidates and no enabled candidate lies
       below it in the signed order modulo 2^14. The candidates of one state lie
       within 3,968 + 992 of each other, less than 2^13, so that order is the
       order of unbounded metrics. With ``viterbi_bound`` this shows by
       induction over steps, without a bound, that the RTL metrics follow the
       unbounded metrics modulo 2^14, so their spread never exceeds 3,968 and
       no compare overflows. The proof runs once per state (tasks ``state0``
       to ``state9``).
   * - ``sova_run``
     - ``nrc_viterbi``, ``nrc_sova``
     - With the path memory output cut to free bits, no run on ``bit_o``
       shorter than 2 (``min_run3`` clear) or 3 (set) is closed. After a flush
       the output is taken to follow a long run of zeros, as the guard does.
   * - ``hold_timing``
     - ``nrc_timing``
     - The loop hold is the defect and settling holds with the defect tail of
       the timing unit document, whose tail counter the RTL matches. In every
       hold cycle without a flush or ``timing_en`` low the loop state and
       ``lock_count_q`` keep their values, and in ``PULL_IN`` so do ``acc_q``
       and the frequency detector's window, counts and clean history. In
       ``ACQUIRE`` and ``TRACK`` the first hold cycle loads the coast value (or keeps
       ``acc_q`` on a lock restart), and ``acc_q`` and ``freq_o`` then stay
       until the hold ends. ``corr_o`` is 0 after every hold cycle. Outside
       holds every lock counter update and state change follows the unit
       document for the error in ``pd_error_q`` and any ``ph_lock_thr``,
       ``ph_exit_thr`` and ``ph_exit_shift``, the load of the ceiling on
       entry to ``TRACK`` included. As progress, from a counter of
       ``c`` a run of passing errors in ``ACQUIRE`` enters ``TRACK`` on its
       (31 - ``c``)-th error, and a run of failing errors in ``TRACK`` leaves
       it on its ``ceil(c/2)``-th error, at most 512 with the 10-bit counter.
       Holds between the errors of a run do not break it. The frequency
       detector's lock decision, and with it ``fd_grid_thr``, is left free, so
       ``PULL_IN`` may move to ``ACQUIRE`` in any cycle without a hold.
       With ``hf_i`` free, no load, copy of the shared integrator, window
       clamp or return acts in a hold, so the properties above hold as
       stated, and ``at_edge_q`` and the settle count, result and origin
       stay frozen from the second cycle of a hold. A return ordered in a
       hold is kept (``return_pending_q``) and takes the state to
       ``PULL_IN`` with the counter at 0 in the first cycle without a hold.
       Outside holds a load writes ``hf_i.freq`` and enters ``ACQUIRE``, a
       member's integrator takes ``hf_i.shared`` (0 outside the pull-in
       range), an aided update takes the exact clamped value of the unit
       document and sets ``at_edge_q`` when limited, and ``at_edge_q`` is 0
       in ``PULL_IN``. With ``settle_en`` set and the last block unsettled,
       the entry update leaves the counter at 30 in ``ACQUIRE``, so a run of
       passing errors enters ``TRACK`` on its (31 - ``c``)-th error or, after
       a wait at 30, on its first error with ``settled_q`` set, and the
       settle count steps by one per phase update and restarts at the end
       of each block of 2^n.
   * - ``timing_progress_prove``
     - ``nrc_timing``, ``nrc_head_freq``
     - One timing loop (beam 0) on a head frequency unit of two beams, whose
       beam 1 is free within the rules of ``hf_o``. A beam in ``PULL_IN``
       that is loaded (``aid`` and ``valid`` set, outside holds, with no
       return ordered or owed) is in ``ACQUIRE`` in the next cycle
       (``a_load_leaves``). After the move of the last shot while beam 0 is a
       member of the shared set, the beam leaves ``PULL_IN`` within 7 cycles,
       as long as aiding stays on, its framer stays active and it sees no
       hold and no clear (``a_shared_entry``). The 7 cycles run from the
       provisional H through the registered ``aid_o`` to the load. A return ordered by the unit is taken in the
       first cycle without a loop hold, with the state at ``PULL_IN`` and
       the counter at 0 (``a_return_taken``). It is owed for at most 64
       cycles after the last cycle with a defect or settle hold input, which
       is the defect tail at 8x (``a_return_bound``). An aided move of
       the integrator in ``ACQUIRE`` or ``TRACK`` outside a hold ends inside
       the window ``[low, high]`` of its cycle, unless it returns the beam
       to ``PULL_IN`` (``a_clamp_inside``). The helpers tie the wrapper's
       defect tail and owed return to the unit and bound the tail and the
       quiet count together.
   * - ``timing_progress_reach``
     - ``nrc_timing``, ``nrc_head_freq``
     - Cover of the same wrapper: the move of the last shot with beam 0 in
       the shared set followed by its exit from ``PULL_IN`` is reached from
       reset (at step 42, depth 50), so the shared entry bound is not
       vacuous.
   * - ``head_freq``
     - ``nrc_head_freq``
     - At two beams. H is 0 while it is not valid, and it is valid only
       while aiding was on in the cycle before. H changes only in these
       ways: a drop, which clears it, the provisional H, which takes the
       shared integrator in the pull-in range and needs a passing window
       result of a member five cycles before, the first confirmation, which
       takes the integrator of a beam confirmed in that cycle and in
       ``TRACK`` in the cycle before (or keeps a provisional H), and a step
       of a confirmed H, which ends between the old H and the integrator of
       a beam that was confirmed two cycles before, read in that cycle.
       A provisional H is dropped only with aiding off or at the end of an
       aided frame that reaches ``aided_limit``, counted by the wrapper from
       the frame length and the strobes. A confirmed H is dropped only with
       aiding off or when a confirmed beam ends its run (it leaves ``TRACK``,
       its framer goes inactive or loses the frame, or ``confirm_frames``
       changes). The helpers tie the confirmed flag to the confirmed set,
       keep the alone set empty without a confirmed H, and compare the frame
       and strobe counts of the wrapper with those of the unit (``a_frames``).
   * - ``hold_posteq``
     - ``nrc_posteq``
     - ``coef_o`` does not change after a hold cycle (defect or settle) or a
       cycle with ``adapt_i`` low that is not the rising edge of a defect
       hold, a flush or the first cycle after reset.
   * - ``hold_fe``
     - ``nrc_fe_ctrl``
     - a code does not change after a cycle in which ``defect_o`` was high,
       its loop was enabled and no flush occurred.
   * - ``outbuf_progress``
     - ``nrc_outbuf``
     - While a beat is stored (``status_o.level`` above 0) and ``tready`` is
       high, ``tvalid`` is low for at most 2 cycles in a row, at any fill
       level of the RAM.
   * - ``apb_progress``
     - ``nrc_apb_bridge``, ``nrc_apb_receiver``
     - An access ends with ``pready_o`` within 32 rounds, counted from the
       later of the start of its access phase and the release of the last
       reset at the top-level inputs, for any clock ratio. A round is counted
       at a ``clk_i`` edge when ``pclk_i`` has risen since the previous round,
       so 32 rounds take at least 32 edges of each clock in turn. The bound
       covers the longest wait allowed by the interface specification, an
       access that starts after a bus reset while the core still executes the
       access the reset cut off and then confirms idle.
   * - ``apb_reset``
     - ``nrc_apb_bridge``, ``nrc_apb_receiver``
     - For any payload, the core executes it no more often than software has
       put it on the bus in an access phase. An access is therefore never
       executed twice across a core reset, and no bus reset makes the core
       execute a payload that software did not issue. The check is bounded
       at 52 steps.
   * - ``apb_reset_reach``
     - ``nrc_apb_bridge``, ``nrc_apb_receiver``
     - Cover of the ``apb_reset`` wrapper: an execution that follows a core
       reset after an earlier execution, the shortest case in which an access
       could run twice, is reached within the 52 steps of ``apb_reset``.
   * - ``xtc_rules_bypass``
     - ``nrc_xtc``
     - With ``subtract`` clear, every output equals the input sample of S
       input strobes earlier (S = 8 + (T - 1) / 2) with its defect flag,
       8 cycles after the input strobe that produces it, for any taps,
       references, holds and writes. This is also the safe state of the
       canceller with adaptation left on. The tap and reference products are
       cut points in this task, so it holds for any product value and the
       adaptation logic falls outside its cone.
   * - ``xtc_rules_latency``
     - ``nrc_xtc``
     - ``eq_o.valid`` is high exactly 8 cycles after every input strobe that
       follows the first S input strobes since a reset or flush, with no flush
       in between, and at no other time. ``tick_o`` is high exactly in the
       cycle after every input strobe.
   * - ``xtc_rules_frozen``
     - ``nrc_xtc``
     - With ``subtract`` clear, and ``adapt`` free, a tap changes only at an
       edge closing a cycle with a tap write to it or with the neighbour's
       ``settle`` in ``neighbour_q``, or at the rising edge of a defect hold
       (restore, whose value is not checked). A clear gives 0 and wins over
       a write, a write gives the written value, and a flush keeps the tap.
   * - ``xtc_rules_hold``
     - ``nrc_xtc``
     - The tap rule of ``xtc_rules_frozen``, with ``subtract`` free, in every
       cycle with ``hold_i.defect`` or ``hold_i.settle`` set or ``adapt_i``
       clear. The partial products of the filter and the update are cut
       points, free in every cycle, because the rule does not depend on their
       values.
   * - ``xtc_rules_inactive0``, ``xtc_rules_inactive1``
     - ``nrc_xtc``
     - A neighbour that is never active (``run`` clear, or lanes in the other
       mode than the delayed ``mode_i``) contributes nothing: with the other
       neighbour held in its settling clear, every output equals the input
       sample as in ``xtc_rules_bypass``, for any taps written to the inactive
       neighbour and with ``subtract`` and ``adapt`` free. Its taps follow the
       tap rule of ``xtc_rules_frozen``. Task ``inactive0`` takes neighbour 0
       as the inactive one and ``inactive1`` neighbour 1.
   * - ``xtc_rules_clear``
     - ``nrc_xtc``
     - Every tap of a neighbour is 0 in the cycle after a cycle with its
       ``settle`` in ``neighbour_q``, whatever the writes, holds and
       adaptation, so the taps stay zero over the whole settling span.
   * - ``hold_xtc``
     - ``nrc_posteq``, ``nrc_xtc``
     - The two units as in a beam of ``nrc_rdc4``, with the canceller's error
       driving the post-equalizer. After every hold cycle (defect or settle)
       or cycle with ``adapt_i`` low that is not the rising edge of a defect
       hold, a flush or the first cycle after reset, every post-equalizer and
       canceller accumulator keeps its
       value, whatever errors the pipelines deliver. A canceller tap is exempt
       only at an edge with a tap write to it or its neighbour's ``settle`` in
       ``neighbour_q``. At the rising edge of a defect hold both units load
       the older snapshot of one common snapshot instant, which the wrapper
       keeps by the rule of the post-equalizer document (one every 128
       cycles, none in a defect hold, in the cycle after one or in a flush).
       The wrapper's snapshots take the initial coefficients at a reset or
       flush for the post-equalizer, and follow the tap write and clear rules
       for the canceller. The partial products of both units are cut points,
       as in ``xtc_rules_hold``.
   * - ``detect_xtc``
     - ``nrc_posteq``, ``nrc_xtc``, ``nrc_viterbi``, ``nrc_sova``
     - The datapath of a beam of ``nrc_rdc4`` from the post-equalizer input to
       ``bit_o``, with the detector counting the canceller's ticks. For any
       strobe spacing, holds and flushes, ``bit_o.valid`` is high exactly 2
       cycles after tick k + L (L = 82) for every k and at no other time. The
       post-equalizer's pairing store is never read empty by the canceller's
       error nor written full, the canceller's store is never read empty by a
       tentative decision nor written full, and the re-serializer and the
       erasure decision queue of ``nrc_sova`` are never read empty nor written
       full.

Input rules
-----------

The wrappers assume only what the specifications promise at the unit inputs.
Reset is asserted in the first cycle of every proof.

* ``nco``: after a reset or flush the lanes may stay invalid, and from the
  first valid word every cycle carries a word until the next flush. ``corr_i``
  is 0 until the first valid word, because the timing loop is flushed with the
  NCO. The mode changes only in a flush cycle. Without the stream rule the
  carry can fall below -0.5 samples when negative corrections arrive on
  several invalid words in a row, which the NCO specification excludes.
* ``detect_latency`` and ``sova_run``: the target and SOVA settings change
  only in flush cycles. Strobes, samples, defect flags and flushes are free.
* ``viterbi_bound``: every radix-4 branch metric is free on its own in 0 to
  31, in units of 32, and one step is taken per cycle. The bound q x 31 (q =
  3 steps for minimum run 2 and 4 for minimum run 3) follows from the same
  reachability argument at any scale, and the solver needs seconds at this
  scale against minutes at full scale.
* ``viterbi_spread``: every flop of the ACS starts free, constrained only by
  the spread of the enabled metrics and by no step being in flight when the
  step enters. Every radix-4 branch metric is free on its own in multiples of
  32 up to 992, the scale of ``viterbi_bound``. ``min_run3`` is free and holds
  through the step. After a reset or flush every metric is zero, which is the
  state of the reference.
* ``hold_timing`` and ``hold_posteq``: every input is free in every cycle,
  settings included (for ``hold_timing`` also ``ph_exit_thr``,
  ``ph_exit_shift``, ``fd_grid_thr``, the settle fields and every field of
  ``hf_i``, including bounds with ``low`` above ``high``). The
  ``hold_timing`` wrapper reads the phase detector's error register, the
  integral increment, the loop state, the counters, the settle registers and
  the frequency registers of the unit by hierarchical reference.
* ``timing_progress``: every input of the timing loop is free in every
  cycle, as in ``hold_timing``, and so are the head frequency settings, the
  frame length and the framer events of both beams. ``hf_i`` of the loop is
  the ``aid_o`` of the unit, so its bounds and H are those of the unit. Beam 1
  stands for any legal timing loop: its state is one of the three states,
  ``pull_in`` implies ``PULL_IN`` without a hold, a window result (with its
  good flag) comes only with ``pull_in``, ``step`` is 0 without a result, and
  ``at_edge`` is clear in ``PULL_IN``. A framer never reports a mark and a
  loss in one cycle. The shared entry bound is claimed only over a wait with
  ``aid_en`` set, beam 0's framer active and no clear or loop hold of beam
  0. A hold or a drop of aiding during the wait ends the claim, and the next
  move of a last shot starts a new one.
* ``head_freq``: the rules of a beam and a framer of ``timing_progress``
  hold for both beams. Settings, the frame length and every other input are
  free. The wrapper reads H, its flags, the shared integrator and the frame
  counts of the unit by hierarchical reference, and its own frame count
  restarts in the cycle of a drop or of a move to pull-in alone, which it
  reads from the unit.
* ``hold_fe``: samples, mode, flush, the loop enables and the initial codes are
  free in every cycle.
* ``outbuf_progress``: beats arrive at most once every ``BEAT_GAP`` (8)
  cycles with free content.
* ``apb_progress`` and ``apb_reset``: both clocks and both resets are free
  top-level inputs under ``multiclock on``, so every ratio and phase of
  ``pclk_i`` and ``clk_i`` is covered and either reset can be asserted at any
  instant, even for less than one clock. The resets reach the units through
  ``nrc_rst_sync``. The two reset stages that follow it in ``nrc_rdc_core``
  are left out, because they only delay the release of the core reset by two
  core edges, which a later rise of the free ``rst_ni`` gives as well. The wait
  bound of ``apb_progress`` therefore counts from two core edges after
  ``rst_ni`` rises in ``nrc_rdc_core``. The APB master follows APB4 and is reset
  with ``presetn_i``. The register bank is replaced by its timing (done
  two core cycles after the access) with free read data and error. Each
  payload field carries a two-bit seed in its low bits and zeros above (in
  ``apb_progress`` the payload and read data are zero, because they never
  steer the handshake). The bridge and receiver store and forward the payload
  bit by bit with no logic across bits, so two bits per field still tell apart
  any mix of fields or bits of two accesses. The core reset status
  (``in_reset``) passes from the receiver to the bridge as in
  ``nrc_rdc_core``.

* ``xtc_rules``: every input is free in every cycle, settings, neighbour
  lanes and ``tentative_i`` included, except as follows. ``xtc_rules_bypass``
  and ``xtc_rules_frozen`` hold ``cfg_i.subtract`` at 0. In
  ``xtc_rules_inactive0`` and ``xtc_rules_inactive1`` the neighbour under
  test is never active by the rule of the unit document (its
  ``neighbour_q.run`` low, or its ``neighbour_q.lanes.mode`` unequal to the
  twice delayed ``mode_i``, which a flush clears), the other neighbour has
  ``settle`` set in every cycle, and no tap write addresses the other
  neighbour. The shadow registers of the wrapper (``neighbour_q``, the
  delayed mode and ``hold_q``) follow the unit document.
* ``hold_xtc``: every input is free in every cycle, settings, strobes,
  neighbour lanes, tap writes and ``tentative_i`` included. The wrapper
  reads the snapshot registers and accumulators of both units by
  hierarchical reference, and asserts that its own snapshots match them, as
  helpers for the induction.
* ``detect_xtc``: as ``detect_latency``, the target and SOVA settings change
  only in flush cycles. The post-equalizer strobes, holds, flushes, the
  canceller and post-equalizer settings, tap writes, neighbour lanes and NCO
  strobes of the reference path are free. The tentative decisions and the
  error come from the detector and the canceller, as in the beam.

``xtc_rules_bypass`` runs at T = 3 (``TAPS`` = 3), a legal build of the
unit. It keeps both neighbours, every tap position class (centre and both
ends) and the full reference delay line, and S and the pipeline scale with T
as the unit document gives them, so the rule is the same at every T. The
inactive, latency and tap proofs run at the shipped T = 5.

The wrapper of the inactive tasks clears its delayed mode in a flush, as the
unit document gives it for ``strobe_delay_q``. ``nrc_xtc`` kept its
``mode_delay_q`` through a flush when the tasks were first written, and they
passed on it too, because the flush also clears the delayed strobes. A
bounded miter against a copy that clears the delayed mode then showed a
different z at 8x on the first output after a flush, and ``nrc_xtc`` now
clears it (``xtc/model_own_mode-1_flushes-10``).

``sova_run`` assumes the re-serializer bookkeeping that ``detect_latency``
proves (never read empty, never written full, occupancy equal to the pointer
distance), so that the run-length proof does not repeat the count.

Under ``multiclock on`` every solver step may toggle either clock, so a bound
of n steps covers at most n/2 rising edges of each clock. The cover
``c_execute_after_core_reset`` of the ``apb_reset`` wrapper reaches the first
execution that follows a core reset after an earlier execution at step 50,
which is the shortest case in which an access could run twice.

Simulation form
---------------

Every property except the pass-through and tap rules of the canceller is also
written as a concurrent assertion in the RTL, or in a checker bound into it, so
Verilator checks it in every unit and top-level test with assertions on.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - proof
     - concurrent assertions
   * - ``nco``
     - ``a_one_strobe_per_word``, ``a_remainder_no_wrap``,
       ``a_carry_only_negative`` and ``a_corr_clamp_held`` in ``nrc_nco``
   * - ``detect_latency``
     - ``bit_per_strobe``, ``constant_latency``, ``bit_ready`` and
       ``no_overflow`` in ``nrc_sova_output``
   * - ``viterbi_bound``, ``viterbi_spread``
     - ``metric_spread`` and ``single_winner`` in ``nrc_viterbi_acs``
   * - ``sova_run``
     - ``run_two`` and ``run_three`` in ``nrc_sova_output``
   * - ``hold_timing``
     - ``a_no_corr_in_hold``, ``a_freq_frozen_in_hold``, ``a_coast_loaded``,
       ``a_no_edge_in_pull_in``, ``a_clamped_update`` and ``a_loaded`` in
       ``nrc_timing``, ``a_window_frozen_in_hold`` in ``nrc_timing_fd``, and
       ``a_loop_frozen_in_hold``, the counter ranges,
       ``a_count_rise_capped``, ``a_track_entered_full``,
       ``a_track_entered_settled``, ``a_wait_below_entry``,
       ``a_track_left_at_zero``, ``a_no_order_in_hold``, ``a_return_kept``,
       ``a_return_applied``, ``a_settle_frozen_in_hold``,
       ``a_settle_result_once``, ``a_entry_bound`` and ``a_exit_bound`` in
       ``nrc_timing_lock``. The exact counter step, the exact clamped value,
       the settle count step and the defect tail have no concurrent form.
       The unit testbench checks them through ``status_o`` and ``hf_o``
       against the bit-true model.
   * - ``timing_progress``
     - ``a_load_leaves``, ``a_return_taken``, ``a_return_bound`` and
       ``a_clamp_inside`` in ``nrc_timing_progress_checker``
       (``dv/unit/timing/nrc_timing_progress_checker.sv``), bound into
       ``nrc_timing`` in the timing testbench, and ``a_lock_takes_shared``
       and ``a_provisional_held`` in ``nrc_head_freq``. In the checker
       ``a_clamp_inside`` also covers a load and excludes only a load from
       outside the window, because the unit testbench drives ``hf_i`` from
       the model with any H. The shared entry bound has no concurrent form
       across both units. Its two halves are ``a_load_leaves`` and
       ``a_hf_provisional_source`` with ``a_lock_takes_shared``.
   * - ``head_freq``
     - ``a_hf_valid_aided``, ``a_hf_provisional_source``,
       ``a_hf_provisional_range``, ``a_hf_first_source``,
       ``a_hf_step_toward``, ``a_hf_kept``, ``a_hf_drop_provisional`` and
       ``a_hf_drop_confirmed`` in ``nrc_head_freq_checker``
       (``dv/formal/head_freq/nrc_head_freq_checker.sv``), bound into
       ``nrc_head_freq`` in the ``nrc_rdc4`` testbench with all four beams.
       The frame count of the wrapper against the unit is a helper and has
       no concurrent form.
   * - ``hold_posteq``
     - ``frozen_in_hold`` and ``frozen_unqualified`` in ``nrc_posteq``
   * - ``hold_fe``
     - ``gain_frozen_in_hold`` and ``offset_frozen_in_hold`` in
       ``nrc_fe_ctrl``
   * - ``outbuf_progress``
     - ``a_output_progress`` and ``a_level_bound`` in ``nrc_outbuf``
   * - ``apb_progress``
     - ``a_access_bound`` in ``nrc_apb_progress_checker``
       (``dv/top/nrc_apb_progress_checker.sv``), bound into every
       ``nrc_rdc_core`` of the top-level testbenches
   * - ``apb_reset``, ``apb_reset_reach``
     - ``a_single_execution`` and ``a_no_execution_in_epoch`` in
       ``nrc_apb_receiver``
   * - ``xtc_rules``
     - ``a_output_count`` and ``a_tick_per_strobe`` for the latency rule and
       ``a_clear_holds`` for the clear rule in ``nrc_xtc``. The pass-through,
       tap and inactive-neighbour rules have no concurrent form. The unit
       tests compare every output and tap with the bit-true model instead.
   * - ``hold_xtc``
     - ``a_frozen_in_hold`` and ``a_restore_from_snapshot`` in ``nrc_xtc``,
       ``frozen_in_hold`` and ``frozen_unqualified`` in ``nrc_posteq``, and ``a_posteq_restored`` and
       ``a_xtc_restored`` in ``nrc_beam_snapshot_checker``
       (``dv/top4/nrc_beam_snapshot_checker.sv``), bound into every
       ``nrc_beam`` of the ``nrc_rdc4`` testbench, which keeps one snapshot
       instant for both units from the beam's hold and flush
   * - ``detect_xtc``
     - ``a_output_count`` and ``a_tick_per_strobe`` in ``nrc_xtc``,
       ``bit_per_strobe``, ``constant_latency``, ``bit_ready``,
       ``no_overflow``, ``decision_ready`` and ``decision_room`` in
       ``nrc_sova_output``, which count ticks with L = 82 in ``nrc_rdc4``,
       ``a_store_read`` and ``a_store_write`` in ``nrc_xtc``, and
       ``fifo_no_underflow`` and ``fifo_no_overflow`` in ``nrc_posteq``

Latency margin
--------------

``detect_latency`` was also run on copies of the detector package with a
smaller ``PIPE_DEPTH``. With L = 61 the proof still passes. With L = 60 or
less the induction fails on the re-serializer being read empty, and a base case
of 40 cycles is too short to show a real case. The shipped L = 64 is therefore
proved with a margin of at least three strobes.

``detect_xtc`` was run on copies of its wrapper with L smaller than the 82
strobes of ``nrc_rdc4``. With L = 81 the proof still passes. With L = 80 the
induction fails on the erasure decision queue being read empty
(``a_decision_ready``), and with L = 78 or less on the decision count. A bit's
erasure decision waits for the canceller output of the strobe 63 places later
(``GUARD_MAX``), which trails the tick by S strobes and the P cycles of the
filter pipeline. The smallest L that passes is 63 + S + P = 81, so the margin of
``nrc_rdc4`` is one strobe, and a change of S, P or ``GUARD_MAX`` must keep L
above that sum.

Results
-------

The table gives the result of ``make formal`` on the committed RTL in a clean
clone, with the proofs run side by side on 8 cores beside other jobs, so the
times are wall-clock times under load.

.. list-table::
   :header-rows: 1
   :widths: 22 14 30 10 24

   * - proof
     - engine
     - depth
     - result
     - run time (s)
   * - ``nco``
     - abc pdr
     - unbounded
     - pass
     - 9
   * - ``detect_latency``
     - smtbmc yices
     - unbounded, induction 24
     - pass
     - 7
   * - ``viterbi_bound``
     - smtbmc yices
     - unbounded, induction 6
     - pass
     - 5
   * - ``viterbi_spread``
     - smtbmc yices
     - one step from any bounded state, which with ``viterbi_bound`` is
       unbounded
     - pass
     - 2 to 16 per state
   * - ``sova_run``
     - smtbmc yices
     - unbounded, induction 6
     - pass
     - 7
   * - ``hold_timing``
     - smtbmc yices
     - unbounded, induction 4
     - pass
     - 3
   * - ``timing_progress_prove``
     - smtbmc yices
     - unbounded, induction 12
     - pass
     - 14
   * - ``timing_progress_reach``
     - smtbmc yices
     - cover within 30 steps
     - reached at step 20
     - 7
   * - ``head_freq``
     - smtbmc yices
     - unbounded, induction 8, at two beams
     - pass
     - 9
   * - ``hold_posteq``
     - smtbmc yices
     - unbounded, induction 4
     - pass
     - 2
   * - ``hold_fe``
     - smtbmc yices
     - unbounded, induction 4
     - pass
     - 3
   * - ``outbuf_progress``
     - smtbmc yices
     - unbounded, induction 8
     - pass
     - 2
   * - ``apb_progress``
     - abc pdr
     - unbounded
     - pass
     - 479
   * - ``apb_reset``
     - abc bmc3
     - bounded, 52 steps
     - pass
     - 199
   * - ``apb_reset_reach``
     - smtbmc yices
     - cover within 52 steps
     - reached at step 50
     - 7
   * - ``xtc_rules_bypass``
     - abc pdr and smtbmc yices
     - unbounded
     - pass
     - 9
   * - ``xtc_rules_latency``
     - abc pdr
     - unbounded
     - pass
     - 52
   * - ``xtc_rules_frozen``
     - smtbmc yices
     - unbounded, induction 6
     - pass
     - 14
   * - ``xtc_rules_hold``
     - smtbmc yices
     - unbounded, induction 6
     - pass
     - 65
   * - ``xtc_rules_clear``
     - smtbmc yices
     - unbounded, induction 6
     - pass
     - 9
   * - ``xtc_rules_inactive0``
     - smtbmc yices
     - unbounded, induction 4
     - pass
     - 39
   * - ``xtc_rules_inactive1``
     - smtbmc yices
     - unbounded, induction 4
     - pass
     - 15
   * - ``hold_xtc``
     - smtbmc yices
     - unbounded, induction 4
     - pass
     - 117
   * - ``detect_xtc``
     - smtbmc yices
     - unbounded, induction 8
     - pass
     - 172

``apb_progress`` needs 32 rounds. With 12, 16, 20 and 24 rounds the solver
finds a counterexample, the longest being an access that starts after a bus
reset while the core still executes the access that the reset cut off, then
waits for the idle handshake and its own execution. Earlier versions of the
proof counted edges of each clock on their own, which a lopsided clock ratio
can pile up without limit, and ended undecided.

``apb_reset`` is bounded at 52 steps, two beyond the shortest case in which an
access could run twice (step 50, shown by ``apb_reset_reach``). An unbounded
run with ``abc pdr`` did not end within 15 minutes.

An unbounded ``viterbi_spread`` by induction over the whole ACS, alone or in
lockstep with the reference, did not end within 15 minutes with yices, and
``abc pdr`` did not end either. The one-step form per state ends in seconds.

The times of ``hold_xtc`` and ``detect_xtc`` are from ``make formal
FORMAL_PROOFS="hold_xtc detect_xtc xtc_rules hold_posteq detect_latency"
FORMAL_JOBS=4`` on a host with a load average of about 35 on 8 cores. Alone
on the same host they took 38 and 44 seconds. Both are shorter than
``apb_progress``, which sets the wall time of the target.
Without its cut points ``xtc_rules_bypass`` took 495 seconds in that run, and
with the reference line lengthened to 21 entries it passed the 900-second time-out
in a ``.ci/run`` beside the mutants. With the products cut it passes in 9 seconds,
and fails as it should on a copy whose adder leaves ignore ``subtract``. ``abc pdr`` on the ``detect_xtc`` wrapper without its helper assertions
had proved 2 of its 10 properties when it reached 900 seconds, so the proof
runs by induction with the helpers.

The times of ``hold_xtc`` and ``xtc_rules_hold`` are from ``sby`` on their
``.sby`` files, as ``make formal`` calls it, one proof at a time at a load
average of about 27 on 8 cores, after ``adapt_i`` was added to both units.
With the partial products not cut, ``make formal FORMAL_PROOFS="hold_xtc
hold_posteq detect_xtc xtc_rules" FORMAL_JOBS=3`` at that load took 585
seconds for ``hold_xtc``, and ``xtc_rules_hold`` reached its 900-second
time-out, so both now cut them. The other ``xtc_rules`` tasks, ``hold_posteq``
and ``detect_xtc`` passed in that run in 13 to 130 seconds.

The times of ``timing_progress_prove`` and ``head_freq`` are from ``make
formal FORMAL_PROOFS="hold_timing timing_progress head_freq" FORMAL_JOBS=2``
at a load average of about 40 on 8 cores, where ``hold_timing`` took 6
seconds. The reach task was added after that run and took 7 seconds in
``make formal FORMAL_PROOFS=timing_progress FORMAL_JOBS=2`` at the same load.

The other canceller times are from ``make formal FORMAL_PROOFS=xtc_rules
FORMAL_JOBS=3`` beside other jobs, those of the inactive tasks at a load average of about
31 on 8 cores. Alone on one core (``taskset``) the inactive tasks took 8 and 7 seconds.
The first runs of ``xtc_rules_bypass`` and the inactive tasks failed: the adder tree
loaded its unused leaves only under reset, so the front end tied them to x and the solver
gave three pair sums any value (at T = 5, eleven strobes of y = 0 after reset gave -79
instead of 0). The unused leaves are now written with zero on every strobe, and
``xtc_rules_bypass`` then passed by ``abc pdr`` in 253 seconds beside other jobs, before
its products were cut. ``xtc_rules_bypass`` runs both engines, because its delay lines and
windows can keep a stale value for any number of cycles without a strobe, which defeats
induction without helpers.

The inactive tasks did not end by ``abc pdr`` within five minutes at T = 3, nor within
four minutes at T = 5, so they now run by induction with helper assertions, which are
proved with the rule and tie every register that can hold a stale value to the wrapper or
to zero:

* ``a_shadows``: the neighbour registers, tick, hold and main delay line of the unit
  equal the shadows of the wrapper, and where the delayed modes differ after a flush
  the delayed strobe is invalid.
* ``a_quiet_path``: every valid bit of the inactive neighbour's reference interpolator
  and alignment shift is 0, and its reference line, window, pipeline carry, decision
  window and window good flags are 0.
* ``a_other_taps``: the taps and both snapshots of the settling neighbour are 0, and the
  error pipeline is empty in any cycle in which its ``settle`` is not in ``neighbour_q``,
  which happens only in the first cycle after reset.
* ``a_store``: the store count is at most its depth, the write pointer is the read
  pointer plus the count, and no entry between them holds a reference of the inactive
  neighbour. The entries have no reset, so the entries outside that range are left free.
* ``a_tree``: every partial product and every adder tree node that does not carry the
  main term is 0.
* ``a_stages``: each filter stage is valid exactly when the wrapper's expected output of
  that strobe is, and then holds its defect flag and 2^14 times its sample.

With these the rule is already 1-inductive, and the tasks run at a depth of 4.

``hold_timing`` was run on copies outside the project with one change each to
the unit or the wrapper. A failure in the induction step leaves the proof
undecided, which ``make formal`` counts as a failure. The base case of 4 steps
cannot reach ``TRACK``, which needs 31 counter updates, so changes to the lock
counter show up only in the induction step. A cover on the same wrapper reached
the entry to ``TRACK`` with the counter loaded above 31 in 35 steps.

.. list-table::
   :header-rows: 1
   :widths: 48 52

   * - change
     - result
   * - exit test on ``ph_lock_thr`` instead of ``ph_exit_thr``
     - ``a_count_step`` fails in the induction step
   * - ceiling fixed at 31 in ``TRACK``
     - ``a_count_step`` fails in the induction step
   * - lower clamp of ``ph_exit_shift`` removed
     - ``a_count_step`` fails in the induction step
   * - ``TRACK`` left at a counter of 1 or less
     - ``a_state_step`` and ``a_track_count`` fail in the induction step
   * - ``TRACK`` entered from a counter of 29
     - ``a_state_step`` and ``a_entry_run`` fail in the induction step
   * - counter left at 31 on entry to ``TRACK`` instead of the ceiling
     - ``a_count_step`` fails in the induction step
   * - state not frozen in a hold
     - ``a_state_frozen`` fails at step 2
   * - lock counter moved by errors in a hold
     - ``a_count_frozen`` and ``a_count_step`` fail in the induction step
   * - ``acc_q`` not kept in a hold
     - ``a_acc_frozen`` fails in the induction step
   * - coast value always ``est_q``
     - ``a_acc_coast`` fails in the induction step
   * - defect tail of 31 at 4x
     - ``a_tail`` fails at step 2
   * - exit bound in the wrapper one error shorter for odd ``c``
     - ``a_exit_bound`` fails in the induction step
   * - window clamp takes ``high`` for an update below ``low``
     - ``a_clamp`` fails in the induction step
   * - ordered return not kept past the first cycle of a hold
     - ``a_return_kept`` fails at step 3
   * - ordered return applied in a hold
     - ``a_state_frozen`` and ``a_state_step`` fail at step 3
   * - settle test ignored at the entry to ``TRACK``
     - ``a_count_step``, ``a_entry_count``, ``a_entry_run`` and
       ``a_entry_wait`` fail in the induction step
   * - shared integrator copied without the pull-in range test
     - ``a_follow`` fails at step 2
   * - load not gated by the hold
     - pass, because the hold comes first in the rules of ``acc_q`` and of
       the state, so the change only alters ``avg_restart_q``, which no
       property of the proof covers

Every canceller property was shown to fail on a copy outside the project
with one change to the wrapper (the unit body was not changed). The change
for ``xtc_rules_bypass`` was made on the copy with the undefined bits read as
zero. With ``subtract`` left free in ``xtc_rules_bypass`` no failure was found
within 24 steps, because a present reference needs a longer run through the
reference path, and the unbounded run did not end within five minutes.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - proof
     - change
     - result
   * - ``xtc_rules_bypass``
     - the expected output taken one strobe early (S - 1)
     - fail at step 17
   * - ``xtc_rules_latency``
     - the expected latency 9 cycles instead of 8
     - fail at step 20
   * - ``xtc_rules_frozen``
     - the clear by ``settle`` not allowed
     - fail at step 3
   * - ``xtc_rules_hold``
     - tap writes not allowed
     - fail at step 2
   * - ``xtc_rules_clear``
     - taps required to stay zero one cycle after the settling span
     - fail at step 4
   * - ``xtc_rules_inactive0``, ``xtc_rules_inactive1``
     - the clear by ``settle`` not allowed
     - ``a_inactive_taps`` fails at step 3 of the base case

The inactive tasks were also run on copies of ``nrc_xtc`` with one change
each. In the task itself a change fails the induction step on the assertion
named below, so ``make formal`` reports the task as undecided. A bounded run
of the task on the same copy with the helpers left out (``smtbmc yices``, 32
or 50 steps) then gives a trace from reset that breaks the rule itself. For
the output changes that run also holds the inputs steady (``eq_i`` and an NCO
strobe with ``mu`` 0 in every cycle, constant lanes with phase lock, skews
+8, ``subtract`` set, no hold and no flush). This only narrows the traces,
so every trace it finds is a trace of the task.

.. list-table::
   :header-rows: 1
   :widths: 34 14 22 30

   * - change to ``nrc_xtc``
     - task
     - induction step
     - bounded run
   * - reference interpolator flushed by ``flush_i`` only
     - ``inactive0``
     - ``a_quiet_path`` fails
     - ``a_inactive_output`` fails at step 34
   * - neighbour active in either mode
     - ``inactive1``
     - ``a_quiet_path`` fails
     - ``a_inactive_output`` fails at step 34
   * - partial products of each neighbour formed from the other neighbour's
       window
     - ``inactive1``
     - ``a_tree`` fails
     - ``a_inactive_output`` fails at step 34
   * - tap update not gated by the window good flags
     - ``inactive0``, ``inactive1``
     - ``a_inactive_taps`` fails
     - ``a_inactive_taps`` fails at step 24 in both, inputs not held steady

``hold_xtc`` was run on copies with one change each to the canceller. The
base case of 4 steps reaches neither a snapshot nor an update, so each change
shows up in the induction step, and ``make formal`` reports the proof as
undecided.

.. list-table::
   :header-rows: 1
   :widths: 48 52

   * - change to ``nrc_xtc``
     - result
   * - snapshot taken in the cycle after a defect hold ends
     - ``a_shadows`` fails in the induction step
   * - ``hold_i.settle`` left out of ``freeze``
     - ``a_xtc_frozen`` fails in the induction step
   * - restore from the newer snapshot
     - ``a_xtc_restored`` fails in the induction step

On a copy whose post-equalizer restores the newer snapshot, the bound checker
``nrc_beam_snapshot_checker`` fails ``top4/xtc_subtract_on`` with
``a_posteq_restored`` on beam 3, while ``top4/xtc_regs4`` still passes.

``detect_xtc`` was run on copies with one change each. Its helper assertions
relate the counts of every store and pipeline to the ticks, so a change shows
up in the induction step of 8 cycles.

.. list-table::
   :header-rows: 1
   :widths: 48 52

   * - change
     - result
   * - ``tick_o`` only for input strobes that produce an output
     - ``a_main_only`` and ``a_strobes_counted`` fail in the induction step
   * - ``POSTEQ_STORE_DEPTH_XTC`` of 16
     - ``a_posteq_count`` fails in the induction step
   * - L = 80 in the wrapper and the soft-output unit
     - ``a_decision_ready`` fails in the induction step


``timing_progress_prove`` and ``head_freq`` were run on copies outside the
project with one change each to the RTL. A change that fails in the base case
gives a trace from reset. The shared exit is first reached at step 20
(``timing_progress_reach``), beyond the base case of 12 steps, so a change
that only delays the exit from shared pull-in shows up in the induction step,
and ``make formal`` reports the proof as undecided. With a depth of 24 the
proof took 130 seconds and still failed such a change only in the induction
step, so the depth stays at 12.

.. list-table::
   :header-rows: 1
   :widths: 48 14 38

   * - change
     - proof
     - result
   * - ``load`` left out of the exit from ``PULL_IN``
     - ``timing_progress``
     - ``a_load_leaves`` fails in the base case
   * - ``load`` only at an exit from ``TRACK``
     - ``timing_progress``
     - ``a_load_leaves`` fails in the base case
   * - a return ordered in a hold kept for one cycle only
     - ``timing_progress``
     - ``a_owed`` fails in the base case, and ``a_return_taken`` with
       ``a_owed`` left out
   * - lower clamp limit taken only above ``high`` (row m52)
     - ``timing_progress``
     - ``a_clamp_inside`` fails in the base case
   * - ``aid_o.aid`` only with a confirmed H
     - ``timing_progress``
     - ``a_shared_entry`` fails in the induction step
   * - provisional H taken from ``shared_q`` instead of the new sum
     - ``head_freq``
     - ``a_provisional_source`` fails in the base case
   * - step of H away from the picked integrator
     - ``head_freq``
     - ``a_step_toward`` fails in the base case
   * - first confirmed H taken from beam 0 always
     - ``head_freq``
     - ``a_first_source`` fails in the base case
   * - drop on any beam at the edge (row m47)
     - ``head_freq``
     - ``a_drop_confirmed`` fails in the base case
   * - frame count restarted at 255 (row m50)
     - ``head_freq``
     - ``a_frames`` fails in the base case

The shared entry bound of 7 cycles is exact for the path through the unit.
With a bound of 5 or 6 the induction step fails. ``head_freq`` runs at two
beams. At four beams its base case of 8 steps passed in 36 seconds, but the
induction step did not end within the 300-second time-out at depths 8 and 6,
and at depth 4 it fails on ``a_provisional_source``, which needs five cycles
of history. ``abc pdr`` at four beams did not end within 600 seconds either. The round-robin pick and the first-confirmation priority at four
beams are therefore checked only by the concurrent assertions in the
``nrc_rdc4`` testbench. The step of the shared integrator, scaled by the
number of members, is not a property of the proof.
