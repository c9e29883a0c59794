Beam datapath
=============

``nrc_beam`` holds one beam's datapath. It registers the ADC pair once and
passes it to the front-end control and the pre-equalizer, and every later unit
takes the output of the unit before it in the same cycle. The units themselves
are specified in their own documents. This page gives only the connections a
reference model needs.

Connections
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - signal
     - connection
   * - ADC input register
     - ``adc_q`` takes ``adc_i`` at every clock edge and resets to zero, so
       ``nrc_fe_ctrl`` and ``nrc_preeq`` see the pair of cycle *t* in cycle
       *t* + 1
   * - beam clear
     - ``beam_flush_q`` takes the inverse of ``enable_i`` at every clock edge
       and resets to one. It is the ``flush_i`` of ``nrc_fe_ctrl`` and
       ``nrc_preeq``
   * - datapath clear
     - ``beam_flush_q`` or the pre-equalizer's ``mode_flush_o`` of the same
       cycle. It is the ``flush_i`` of ``nrc_nco``, ``nrc_interp``,
       ``nrc_timing``, ``nrc_posteq``, ``nrc_viterbi``, ``nrc_sova`` and
       ``nrc_framer``. ``nrc_outbuf`` has no clear
   * - front-end mode
     - ``nrc_fe_ctrl.mode_i`` is the pre-equalizer's active mode
       (``status_o.mode``) of the same cycle
   * - defect
     - ``nrc_fe_ctrl.defect_o`` drives ``defect_o`` of the beam, the
       pre-equalizer's ``defect_i`` and ``hold.defect`` in the same cycle
   * - settling hold
     - ``hold.settle`` is the pre-equalizer's ``settle_o`` of the same cycle.
       ``nrc_timing`` and ``nrc_posteq`` take ``hold``
   * - pre-equalized lanes
     - ``lanes_o`` feeds ``nrc_nco``, ``nrc_interp`` and ``nrc_timing`` in the
       same cycle
   * - timing loop
     - ``nrc_timing.freq_o`` and ``corr_o`` feed ``nrc_nco`` in the same
       cycle, and ``nrc_nco.remainder_o`` and ``strobe_o`` feed
       ``nrc_timing``
   * - strobes
     - ``nrc_interp.strobe_o`` feeds ``nrc_posteq``
   * - equalized samples
     - ``nrc_posteq.eq_o`` feeds ``nrc_viterbi`` and ``nrc_sova``, and
       ``nrc_viterbi.tentative_o`` feeds ``nrc_posteq``
   * - reacquisition
     - ``reacquire_q`` (see below) is ``nrc_sova.reacquire_i``
   * - detected bits
     - ``nrc_sova.bit_o`` feeds ``nrc_framer``, and ``nrc_framer.beat_o``
       feeds ``nrc_outbuf``
   * - sync search enable
     - ``nrc_framer.search_en_i`` is ``nrc_timing.status_o.phase_lock`` or
       the inverse of ``timing_en`` of the same cycle
   * - monitor taps
     - ``phase_error_o`` is ``nrc_timing.phase_error_o``, ``eq_sample_o`` is
       ``nrc_posteq.eq_o`` and ``beat_o`` is ``nrc_framer.beat_o``, each of the
       same cycle, for the quality monitor
   * - DAC codes
     - ``gain_code_o`` and ``offset_code_o`` come from ``nrc_fe_ctrl`` and
       ``cutoff_code_o`` from ``nrc_preeq``, without further registers

Reacquisition flag
------------------

Bits detected while the loops pull back in are not reliable, and the ECC must
see them as erasures. The common case is a hold that reaches its budget in the
front end (see *Front-end control*, section Hold budgets and disable). The
disable clears both front-end lock bits, and the loops then acquire again on a
signal that is still weak. In a slow fade the timing loop also leaves
``TRACK`` before any defect is flagged, and bits can slip while it pulls in.
The beam therefore keeps one flag, ``reacquire_q``. It is set by a disable and
by a loss of phase lock, and it stays set until every enabled loop is locked.
It reaches the soft-output unit as ``reacquire_i``, which erases the bits of
the span and applies the erasure guards around it (see *Viterbi detector and
soft-output unit*, section LLR and erasure).

A loss of gain or offset lock alone starts no span. The gain loop leaves lock
whenever it follows a fast change of the level, such as a 6 dB step, and the
bits stay good while it does. Such a loss only delays the end of a span that
is already open. Phase lock that has not been reached since the last clear
cannot be lost, so the first acquisition after reset, a beam enable or a mode
change is not erased.

The signals below are taken in the same cycle. The lock bits are
``gain_lock`` and ``offset_lock`` of ``nrc_fe_ctrl.status_o`` and
``phase_lock`` of ``nrc_timing.status_o``, and ``drift_disable`` is the field
of ``nrc_fe_ctrl.status_o``. The enables are ``gain_en`` and ``offset_en`` of
the beam's ``fe_cfg_i`` and ``timing_en`` of its ``timing_cfg_i``, which are
the effective enables after the calibration sequencer.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - signal
     - definition
   * - ``lost``
     - phase_lock_q & ~phase_lock & timing_en
   * - ``locked``
     - (gain_lock \| ~gain_en) & (offset_lock \| ~offset_en) & (phase_lock
       \| ~timing_en)

``phase_lock_q`` and ``reacquire_q`` are 0 after reset. At each edge the
first row that applies sets them.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - condition
     - next state
   * - datapath clear
     - phase_lock_q' = 0, reacquire_q' = 0
   * - ``lost`` or ``drift_disable``
     - phase_lock_q' = phase_lock, reacquire_q' = 1
   * - ``locked``
     - phase_lock_q' = phase_lock, reacquire_q' = 0
   * - otherwise
     - phase_lock_q' = phase_lock, reacquire_q unchanged

A strobe that arrives at ``nrc_sova`` in cycle *t* is unreliable when
``reacquire_q`` is 1 in cycle *t*. The flag lags the loops by one cycle, and
the loops judge samples that are still in the pre-equalizer, interpolator and
post-equalizer pipelines, so a lock loss marks strobes that left the ADC a
little after the samples that caused it. ``SOVA.guard_pre`` covers that
delay.

A disable clears both front-end lock bits at the edge at which
``drift_disable`` rises, so a span started by a disable lasts at least until
both front-end loops lock again. The timing lock bit is cleared by every
datapath clear together with ``phase_lock_q``, so the clear itself starts no
span.

The RTL checks the flag with concurrent assertions in ``nrc_beam``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - assertion
     - property
   * - ``a_reacquire_start``
     - ``lost`` or ``drift_disable`` outside a clear sets the flag at the next edge
   * - ``a_reacquire_end``
     - ``locked`` without ``lost``, ``drift_disable`` or a clear clears it
   * - ``a_reacquire_stays``, ``a_reacquire_rise``
     - the flag stays set while a loop is out of lock and rises only on ``lost`` or
       ``drift_disable``
   * - ``a_reacquire_clear``
     - a datapath clear clears it

Settings reach the beam from the register bank, whose timing is given in the
interface specification.
