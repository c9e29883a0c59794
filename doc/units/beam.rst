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

Settings reach the beam from the register bank, whose timing is given in the
interface specification.
