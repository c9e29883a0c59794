Top-level test plan
===================

The top-level testbench ``tb_nrc_rdc1`` (``dv/top``) runs one ``nrc_rdc1`` in a
closed loop with a behavioural analog front end. The AFE model turns the gain,
offset and cutoff codes of the design into a VGA gain, an offset and a one-pole
low-pass, delays the codes by ``+afe_latency`` core cycles (4 by default) and
quantizes to 8-bit ADC samples with clipping. Its input is either the
waveform written by the channel model (``dv/model/channel.py``, one line per
core clock with the pre-AFE signal of both lanes) or an internal source, a
run-length-limited PRBS or a sine, for tests that need no channel model.

Registers are reached through an APB4 driver whose addresses come from the
software header ``nrc_regs.h``, read through DPI-C (``dv/top/nrc_regs_dpi.c``),
so the testbench and the software use one map. The stream is taken by an
AXI4-Stream sink with random and long backpressure. Concurrent assertions check
the stability rules, and every accepted beat is recorded. Reset values and
access types are typed into the testbench from the interface specification,
and from the unit specification where it refines a register default.

Every test has a cycle watchdog (``+max_cycles``, 200,000 core cycles unless
the test sets its own bound) and starts from random initial state
(``+verilator+rand+reset+2``). A test passes only when the binary exits 0 and
prints ``TEST PASSED``.

Running
-------

The Makefile target ``make test-top`` builds the testbench once from
``dv/top/tb.f`` and runs every line of ``dv/top/tests.txt``. A single test is
run as ``build/test/top/sim +test=<name> +root=<repository> +rundir=<folder>``.

.. list-table:: Plusargs
   :header-rows: 1

   * - plusarg
     - default
     - meaning
   * - ``+test``
     -
     - test name from ``tests.txt``
   * - ``+seed``
     - 1
     - seed of the channel model
   * - ``+max_cycles``
     - 200000
     - watchdog bound in core cycles
   * - ``+pclk_ratio``
     - 3.0
     - ``pclk_i`` period over ``clk_i`` period
   * - ``+bp_ready_pct``
     - 100
     - probability in percent of ``tready`` in a cycle
   * - ``+bp_stall_period``, ``+bp_stall_len``
     - 0, 0
     - mean spacing and length of long ``tready`` stalls in core cycles
   * - ``+afe_latency``
     - 4
     - AFE code latency in core cycles (1 to 64)
   * - ``+afe_src``, ``+afe_amp``, ``+afe_osr``
     - prbs, 48, 4
     - internal source, amplitude in ADC LSB, samples per bit
   * - ``+wave``
     -
     - waveform file for the AFE instead of the internal source
   * - ``+compare``
     - 1
     - 0 skips the bit-true replay in tests that run it
   * - ``+dropouts``
     - 3
     - number of dropouts in ``dropout_campaign``
   * - ``+mode``
     - 0
     - 1 runs ``dropout_campaign``, ``acquire`` and ``acq_cal`` at 8x
   * - ``+freq_offset``, ``+snr_db``
     - 0.01 and 26 in ``dropout_campaign``, 0.02 and 26 in ``acquire`` and ``acq_cal``
     - channel frequency offset and SNR of the tests that write their own
       channel parameters
   * - ``+report_only``
     - 0
     - 1 lets ``dropout_campaign`` list its misses without failing on them
   * - ``+report``
     - 0
     - 1 prints the recovery figures of every dropout in ``dropout_campaign``
   * - ``+designed_bank``
     - 0
     - 1 loads the pre-equalizer bank that ``dv/model/preeq_bank.py`` designs for the
       channel case in place of the pass-through bank, in the tests that start a read from
       a case file
   * - ``+sinc_cutoff``
     - 0
     - a cutoff in units of the bit rate loads a Hamming-windowed sinc with a DC gain of
       one (17 taps at 4x, 33 at 8x, from ``dv/model/preeq_bank.py --sinc``) in place of
       the pass-through bank in ``acq_cal`` and the ``nrc_rdc4`` acquisition tests
   * - ``+tim_settle``
     -
     - ``TIM_SETTLE`` in hex, written before the enable in ``acq_cal`` and the
       ``nrc_rdc4`` acquisition tests

Files written
-------------

Each test writes into its run folder (``+rundir``). The traces follow the
formats agreed with the Python models.

.. list-table::
   :header-rows: 1

   * - file
     - content
   * - ``adc.trace``
     - ``<cycle> <adc0> <adc1> <gain_code> <offset_code> <cutoff_code> <defect>``
       per core clock after the reset release, values as sampled at the rising
       edge (``adc`` and ``offset_code`` signed)
   * - ``regs.trace``
     - ``<cycle> <addr hex> <data hex>`` per executed register write
   * - ``beats.trace``
     - ``<beat index> <tdata hex> <tuser hex> <tlast>`` per accepted beat
   * - ``channel.*``
     - waveform, transmitted bits, sync and defect lists from the channel model

Observation points
------------------

Seven internal points are used, each named in a specification. The register
bank port and the canceller ports are reached by their instance paths, and the
others by ``bind`` to the module.

.. list-table::
   :header-rows: 1

   * - point
     - use
   * - ``nrc_nco.remainder_o`` (the remainder register ``remainder_q``)
     - timing loop latency, strobe grid in ``nco_wrap``
   * - ``nrc_nco.carry_q``, the unused part of a split correction
     - timing loop latency
   * - ``nrc_sova`` ports ``eq_i.valid``, ``bit_o.valid`` and ``flush_i``
     - detection latency and strobe count
   * - ``nrc_nco.strobe_o`` (``valid``, ``base`` and ``mu``)
     - strobe instants for the timing recovery measurement
   * - ``nrc_posteq.eq_o`` (``valid`` and ``sample``)
     - equalized error for the LMS recovery measurement
   * - ``u_core.u_regbank`` ports ``access_i``, ``write_i``, ``addr_i``,
       ``wdata_i``, ``strb_i``, ``done_o`` and ``error_o``
     - regs trace, a write is logged in its execution cycle when ``done_o``
       comes without ``error_o``
   * - ``nrc_xtc`` ports ``hold_i.defect`` and ``tap_write_i`` of beam 1 in
       ``nrc_rdc4``
     - restore edges and the tap writes that meet them in ``audit_tap_restore``

The bit-true replay (``dv/model/compare.py``) is called by the tests marked
below with the adc, regs, beat and tready traces of the run. A mismatch, or a
replay that cannot run, fails the test.

Checks common to every test
---------------------------

The stream is checked on every accepted beat: ``tvalid`` is never dropped and
the payload never changes while stalled, nothing is unknown on a valid beat,
and ``tvalid`` is low during a core reset and in the first cycle after it, so
at the first five clock edges after ``rst_ni`` rises. The first beat taken
after a core reset must carry frame start (``nrc_axis_reset_checker``, bound
into every stream checker).
Every APB access outside a reset must finish within 5 ``pclk_i`` plus 8
``clk_i`` cycles. While a core reset is asserted the DAC codes must be 128, 0
and 8 and ``defect_o`` low, and while a bus reset is asserted ``pready_o``,
``pslverr_o``, ``prdata_o`` and ``irq_o`` must be low. These reset checks start
at the second clock edge of the power-on reset, because a reset synchronizer
that starts at 0 from random initial state clears the flops behind it only at
the first edge.

Recorded frames are checked for structure: each packet starts with a frame
start, has ``frame_beats`` beats unless truncated, carries no frame start or
overflow flag inside, keeps its slip and unsynchronized flags on every beat,
and every bit obeys the LLR sign rule (bit 1 gives an LLR of 0 or below), no
LLR is -32 and every erased bit has LLR 0. The BER meter aligns each frame to
the transmitted bits by 96 bits from its first bit that is not erased (at most
one mismatch in eight of the bits compared). It searches 256 bits either side
of the end of the frame before and then the whole sequence, and counts errors
on bits that are not erased. A frame that cannot be aligned still moves the
search on by its length. Bits past the end of
the transmitted sequence are not compared. A test that makes the waveform jump
declares the jump to the meter, which then compares the bits after it with the
transmitted bits shifted by the jump and leaves out the 16 bits around it.

Recovery measurement
--------------------

Tests with dropouts judge every defect span of the channel model by the rules
of the interface specification, section Defect recovery. The channel model
lists each span with its first and last transmitted bit and the core cycles of
both, and writes the samples per bit of its bit clock. From the moment the AFE
model starts reading the waveform, the testbench records, once per waveform
line, the gain code, the offset code and ``defect_o``. It also records the
instant of every strobe (twice the line index plus ``base`` and ``mu``/256 in
ADC samples at 4x, twice the line index plus twice ``mu``/256 at 8x) and every
post-equalized sample. The values are taken at the falling clock edge, when
the outputs of the rising edge have settled.

For each span the testbench forms the reference over the 1,000 bits before
the start. The gain and offset medians, the strobe-to-bit offset *k* from the
first strobe of the reference, the mean strobe phase and the equalized error
power are taken there. For the error power the post-equalized samples are
aligned to the target levels of the transmitted bits by the shift of smallest
error power within 64 bits of *k*. It then checks bits 100 to 1,100 after the
end against the tolerances of the specification and the transmitted bits.
The names of the failed checks are printed with the figures:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - name
     - meaning
   * - ``gain``, ``offset``
     - a code more than 4 away from its reference median
   * - ``timing``
     - a 25-strobe block mean more than 0.15 bit from the reference phase
   * - ``lms``
     - a 250-strobe block with more than 1.5 times the reference error power
   * - ``slip``
     - a block phase off by more than half a bit, a frame off the grid of the
       last frame before the defect, or a frame with the slip, unsynchronized
       or truncated flag
   * - ``errors``
     - a bit error or an erased bit
   * - ``no-frame``, ``no-defect``, ``no-data``
     - bits 100 to 1,100 after the end not all inside aligned frames,
       ``defect_o`` never high over the span, or the run ended before bit 1,100

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - test
     - checks
     - requirement or review case
   * - ``reg_reset``
     - every register of the global window and of beam 0 reads its reset value,
       status registers read 0 in undefined bits, mode, bank and swap pending
       are 0 and the cutoff code 8
     - register map
   * - ``reg_access``, ``reg_access_slow``, ``reg_access_fast``
     - every RW register written with random data and random strobes reads
       back the strobed bytes of its writable bits; RO registers, unmapped
       addresses (the unlisted offsets of the calibration, quality monitor and
       preset ranges and the canceller offsets of beam 0 among them) and beam
       windows that are not built end with
       PSLVERR and read data 0 and change nothing; a swap moves the shadow bank
       into the active bank with its new cutoff code. Bus clock 3, 11 and 0.37
       times the core clock period. The registers of the calibration
       sequencer, the quality monitor and the preset table are not in the
       testbench's register table, so their read-back is not checked here.
       Their reset values are checked by ``reset_values``.
     - APB access outcomes
   * - ``reg_swap_pending``
     - with the longest AFE latency and a fast bus, a shadow write and a swap
       request while a swap is pending end with PSLVERR and change nothing
     - APB access outcomes, "bank swap with cutoff change"
   * - ``reset_core_mid``
     - core reset alone during stream and register traffic: accesses in reset
       end with PSLVERR and data 0, a write in the first bus cycle after the
       release is either executed (OKAY) or not (PSLVERR), every RW register
       is back at its reset value, frames resume after reconfiguration; the
       traces restart during the reset, so the bit-true replay starts from
       the model's reset state at the release and covers everything after it
     - each reset alone, "reset-epoch rule"
   * - ``reset_bus_mid``
     - bus reset alone during traffic: the stream keeps its grid with no
       truncation or overflow, core registers keep their values, an access
       started in the first bus cycle after the release completes with OKAY and
       correct data, an abandoned write leaves the old or the written value;
       bit-true replay of the whole run, with the writes that were executed
     - each reset alone
   * - ``reset_core_mid_8x``, ``reset_bus_mid_8x``
     - the checks of ``reset_core_mid`` and ``reset_bus_mid`` at 8x on a
       12,000-bit channel with 1,024-bit frames (``top_reset_8x.json``), the
       reset at cycle 20,000. After the core reset the read is configured
       again at 8x, and ``STATUS`` must show 8x once frames have resumed
     - each reset alone, "reset-epoch rule"
   * - ``reset_core_short``
     - with ``pclk_i`` 16 times slower, a core reset of 1 to 3 core cycles is
       placed at every core cycle of a write and of a read; every access ends
       with OKAY or PSLVERR, a PSLVERR read returns 0, and afterwards the
       register holds its reset value, so no access was executed after the
       reset
     - "reset-epoch rule" (short core reset at each handshake phase)
   * - ``reset_release_slow``, ``reset_release_fast``, ``reset_release_near``
     - core resets of a third of a core cycle to two bus cycles, at four
       phases of the bus clock, each followed by one write or read of
       ``CAL_TMO_GAIN``. The bus cycle in which ``psel_i`` rises is swept from
       two cycles before the release to past the reset epoch (8 ``clk_i`` plus
       3 ``pclk_i`` cycles). An access that ends with OKAY must have been
       executed exactly once at the register bank port, a read must return
       the reset value and a write must be in the register afterwards. An
       access that ends with PSLVERR must not have been executed, a read must
       return 0 and the register must keep its reset value. Every access after
       the epoch must end with OKAY. The test fails unless an access at or
       before the first bus cycle is refused and an access inside the epoch
       ends with OKAY, and, with ``pclk_i`` at least ten times slower, unless
       an access in the first bus cycle ends with OKAY. Bus resets follow, and
       an access in each of the first three bus cycles after them must end
       with OKAY. Bus clock 12, 0.37 and 1.3 times the core clock period.
     - each reset alone, "reset-epoch rule"
   * - ``reset_values``
     - every register of the map, the calibration sequencer, the quality
       monitor and the preset table included, is read after power-up, after a
       core reset alone and after a bus reset alone. Before the two resets
       every writable register holds a legal value away from its reset value,
       a 40,000-bit channel with 512-bit frames (``top_reset_values.json``)
       streams, and writes run on the bus. Before the core reset a short
       silence raises ``defect_start`` and every beam swaps to its trial
       shadow bank with cutoff code 5. After power-up and after the core reset
       every register must read its reset value (live status in its defined
       bits only, but bank, swap pending and cutoff code in full), and
       ``irq_o``, high when the core reset comes, must be low one core clock
       plus three bus clocks later. After the bus reset
       every writable register must keep its value (the one under write
       traffic may hold a written value), counters must not fall, event bits
       must stay set, a read in the first bus cycle of the release must end
       with OKAY and correct data, and the stream must go on with no
       truncated, overflow or unsynchronized frame. The quality monitor runs a
       window of 512 crossings with the pattern check on before each reset
       (beam 0, and beams 3 and 2 in ``reset_values4``), and the silence falls
       into the window before the core reset. The jitter, the three counts and
       the fullest histogram bin must then be non-zero, and ``invalid`` set
       before the core reset only. After power-up and the core reset every
       monitor register but ``QM_CTRL`` must read 0, the fullest bin included,
       and after the bus reset each must keep its value
     - each reset alone, register map
   * - ``reset_stream``
     - six core resets while the channel of ``reset_values`` streams with
       ``tready`` high half of the time, three of them while a beat waits for
       ``tready``, lasting a third of a core cycle to 20 cycles. The checks
       common to every test apply, and the first beat after each reset must
       open a frame
     - each reset alone, output stream
   * - ``idle_after_reset``
     - the channel of ``reset_values`` is on ``adc_i`` from before power-up.
       After power-up, and after a core reset alone, a bus reset alone and both
       resets made in mid-stream with writes on the bus, the beam must stay
       idle for 3,000 cycles with no NCO strobe, ``tvalid`` low, codes 128, 0
       and 8 and ``defect_o`` low in every cycle. ``CTRL`` must read 0 after
       every reset that includes a core reset, ``STATUS`` bits [9:0] must read
       0, ``CODES`` 0x0008_0080, ``OUTBUF_LEVEL`` 0, and ``EVENT`` and the
       counters must not move (0 after a core reset). The first access after
       each reset is a write of ``SYNC_PATTERN`` or ``SYNC_MASK``. After a core
       reset it starts 6 ``clk_i`` plus 4 ``pclk_i`` cycles after the release,
       the first access past the reset epoch, and after a bus reset alone in
       the first bus cycle of the release. It must end with OKAY and read
       back, except after a bus reset alone made while the beam runs, where
       ``CTRL`` keeps the beam enabled, so the write must end with PSLVERR and
       change nothing while the stream goes on. The bus reset is made once
       with the beam running and once with it disabled. After each idle span
       the beam is enabled and must strobe and send 8 beats
     - Beam enables and start-up, each reset alone
   * - ``qmon_pattern``, ``qmon_pattern_run2``, ``qmon_pattern_8x``
     - The channel writes the format's test pattern in 512-bit frames at 30 dB
       (``top_qmon_pattern*.json``, minimum run 3 at 4x, run 2 at 4x and run 3
       at 8x). Every frame after the first has whole groups of two or three
       channel bits flipped, alone or in clusters, so that the runs stay
       legal. Once three frames have arrived, a window of 2,048 crossings with
       the pattern check on is started in the middle of a frame. The check is
       switched off by a write of ``QM_CTRL`` as the mark of the ninth frame
       after the start arrives, so exactly eight whole frames are checked.
       ``QM_BITS``, ``QM_BIT_ERRORS`` and ``QM_ERROR_EVENTS`` must equal the
       counts that the testbench forms from those frames of the received
       stream by the rules of the quality monitor unit specification, and the
       error counts of the eight frames must equal those of eight consecutive
       transmitted frames (a frame with erased bits may show fewer). After
       ``done``, ``invalid`` must be set exactly when ``defect_o`` rose in the
       window, and at minimum run 3 ``defect_o`` must stay low.
       ``QM_STATUS``, ``QM_JITTER``, the counts and all 64 bins read through
       ``QM_HIST_SEL`` and ``QM_HIST_DATA`` must equal the quality monitor of
       the bit-true replay, which must also agree in every cycle and beat
     - quality monitor, bit errors and error events against the test pattern
   * - ``qmon_defect``
     - as ``qmon_pattern``, with a 300-bit dropout to 10 % at bit 4,600
       (``top_qmon_defect.json``). ``defect_o`` must rise in the window, the
       checked frames must hold erased bits, which the counts leave out, and
       ``QM_STATUS.invalid`` must be set
     - quality monitor, a window that a defect touched
   * - ``read_4x``, ``read_8x``
     - 12,000 and 8,000 bits at 30 dB SNR: frame structure, frames on the sync
       grid, first frame within 3,000 bits, BER reported, bit-true replay
     - normal read, first sync within 3,000 bits
   * - ``acq_plus2``, ``acq_minus2``
     - 2,048-bit frames at +2 % and -2 % frequency offset and random phase:
       first sync within 3,000 bits, grid kept
     - "acquisition budget", first sync within 3,000 bits
   * - ``acq_early_mark``
     - 2,048-bit frames at +2 % with the first mark at bit 40, before the
       timing loop has phase lock (seed 200): the mark is ignored, the first
       frame starts at the next mark, grid kept, bit-true replay
     - sync search waits for phase lock
   * - ``long_run``, ``long_run_minus2``
     - +2 % and -2 % offset with runs up to 9 bits: no slip, grid kept;
       bit-true replay
     - longest allowed run at the largest offset
   * - ``nco_wrap``
     - timing loop off, period exactly 4.0 samples: one strobe every two
       cycles and a remainder that stays on whole samples, so the NCO wraps
       exactly at strobe boundaries; bit-true replay
     - NCO wraps at a strobe boundary
   * - ``detect_latency_4x``, ``detect_latency_8x``
     - the probe on ``nrc_sova`` measures, for every bit, the strobe index two
       cycles before it leaves minus the bit index; the value must be constant,
       equal ``BUILD.detect_latency`` and at most 96
     - detection latency, "re-serializer sized at the clamp rate"
   * - ``timing_latency_4x``, ``timing_latency_8x`` and the ``_plus2``,
       ``_minus2`` variants
     - two instances see the same samples except one sample next to a zero
       crossing of the pass-through pre-equalizer output, which is moved
       towards or away from zero without changing its sign. The first cycle
       in which ``remainder_q`` or ``carry_q`` of ``nrc_nco`` differs gives
       the latency from the ADC port. Trials cover both lanes, the earlier and
       the later sample of a crossing and ``exp_phase`` in steps of one sample
       (four at 4x, eight at 8x), the PRBS
       bit phase is shifted between trials, and the ADC pair is delayed by
       one cycle (the AFE code latency shortened by one) so that the next pair
       is known when the sample is chosen. Every lane and place in the
       crossing, and every cycle after the last strobe, must respond, and no
       trial may exceed 12 cycles. The phase detector threshold is set to 4,
       and at 8x the bank weights both samples of a pair by one half.
     - timing loop latency, "phase correction through the remainder"
   * - ``overflow``
     - the stream is held until the output buffer overflows: ``OUTBUF_LEVEL``
       reaches 256, the overflow flag follows the cut, the lost beats counted
       from the transmitted bit positions equal ``CNT_LOST_BEATS``, and
       ``EVENT.overflow`` is set. Each overflow frame starts on the grid of the
       frame before it, and from the last one on at least two full frames
       follow on the grid with no flag; bit-true replay with the tready trace
     - output backpressure until overflow, "truncated frame keeps tlast"
   * - ``overflow_8x``
     - the checks of ``overflow`` at 8x with 512-bit frames
       (``top_overflow_8x.json``), the stream held from cycle 16,000 for
       24,000 cycles
     - output backpressure until overflow
   * - ``swap_traffic``, ``swap_cutoff``
     - a swap during a read, with the same cutoff and with cutoff 9 (AFE
       latency equal to ``PEQ_CFG.afe_latency``): the bank changes, the code
       goes out, no slip, truncation or grid break; bit-true replay
     - bank swap under traffic, "cutoff and coefficients swap apart"
   * - ``mode_change``, ``mode_change_8x4``
     - the channel changes from 4x to 8x (``mode_change_8x4`` from 8x to 4x)
       at the point of a mode swap: the active mode becomes the new one. The
       frame open at the flush ends with ``tlast``, and when it is short with
       the truncated flag and an erased last bit, and it is the only truncated
       frame. The first frame of the new mode has neither the slip nor the
       unsynchronized flag and starts within 3,000 bits of the new-mode part of
       the channel, and the frames after it keep the grid; bit-true replay
     - 4x to 8x mode change and the reverse
   * - ``dropout_sync``
     - a 400-bit dropout starting inside a sync mark: ``defect_o`` rises, the
       miss is excused (no sync loss or realignment), grid kept, and the span
       recovers by every rule of the recovery measurement
     - dropout starting inside a sync mark, "excused flywheel misses"
   * - ``noise_only``, ``noise_only_8x``
     - 44,000 bits of noise only, 10 dB below the nominal signal, at 4x and 8x:
       ``defect_o`` low for at least 40,000 bits, ``FREQ`` moves, frequency
       lock, phase lock and sync state read 0 at every poll, no sync found and
       no beat on the stream
     - frequency lock on noise
   * - ``late_signal``
     - the AFE is silent for 4,000 cycles after the beam is enabled: codes 128
       and 0, ``defect_o`` high from cycle 100, dropout status. Then the
       channel of ``read_4x`` starts: ``defect_o`` low from 34 cycles after it,
       and the checks of ``read_4x`` with bit-true replay apply
     - no signal and restart in the front-end control unit
   * - ``dropout_mark_end``
     - with a window of 7 bits and a loss limit of one miss, the mark of frame 4
       is written inverted and a 400-bit dropout is placed so that its defect
       flag ends within 7 bits of that mark's start, in the last two windows of
       the ``2W + L`` steps that excuse its miss. The end of the flag is found
       from the erased bits less ``SOVA.guard_post`` and must fall there. The
       miss must be excused: one sync missed, no slip, sync loss, realignment
       or flagged frame, a flywheel frame at the damaged mark and the next frame
       one frame length later, the sync state locked at the end; bit-true replay
     - "excused flywheel misses" at the end of a defect span
   * - ``dropout_5000``
     - a 5,000-bit dropout at 512-bit frames: the same checks
     - "excused flywheel misses", "coasting on the slow frequency average"
   * - ``dropout_lock``
     - a 1,000-bit dropout at bit 4,000 of a channel at +2 % offset and 26 dB,
       so the loop coasts soon after lock: the checks of ``dropout_sync``;
       bit-true replay
     - defect recovery within 100 bits with no slip
   * - ``dropout_long_run``
     - the channel (+2 %, 26 dB, runs up to 9 bits) is made once without a
       defect, and a 1,000-bit dropout is then placed so that it ends in the
       middle of the first 9-bit run after bit 5,000. The second channel must
       carry the same bits. The checks of ``dropout_sync``; bit-true replay
     - longest allowed run at the largest offset, defect recovery
   * - ``level_step``
     - the AFE input falls by 6 dB at bit 8,000 of a 20,000-bit channel at
       +1 % and 26 dB. The gain code must rise by 53 to 66 codes (59.3 for
       6.02 dB), settle within 4 codes of its final median within 4,000 bits,
       and ``defect_o`` may rise at most once after the step. From the bit at
       which the gain code has settled, no bit may be in error or erased, and
       no frame may carry the slip, unsynchronized or truncated flag; grid
       kept; bit-true replay
     - level changes in *Front-end control*, "hold budgets"
   * - ``level_rise_20db``, ``level_fall_20db``, ``level_rise_32db``, ``level_fall_32db``,
       ``level_rise_8x_20db``, ``level_fall_8x_20db``
     - with a bank designed for the channel (+0.5 %, 20 or 32 dB), the AFE input is scaled
       by 2 or 0.5 at bit 6,000 at 4x or bit 5,000 at 8x, after ``STATUS`` has shown all
       four locks. The loops have followed once ``STATUS`` shows gain and offset lock again
       after gain lock was lost. Holds (rises of ``defect_o``) that start within 100 bits of
       the end of the one before count as one. The step may cause one hold, and no hold may
       start after the loops have followed
     - Register defaults in *Front-end control*, no repeated holds after a 6 dB step
   * - ``level_drop_20db``, ``level_drop_8x_20db``, ``level_drop_model_20db``
     - as the level steps above, with the signal of the channel falling by 6 dB at the same
       bit and its noise unchanged, on seeds whose falls set the dropout flag.
       ``level_drop_model_20db`` is the channel of ``make level-steps`` at 4x with a code
       latency of 16. The step may cause one hold, and no hold may start after the loops
       have followed
     - Dropout, Catch-up and Register defaults in *Front-end control*
   * - ``sync_loss``
     - the waveform skips 300 bits at 30 dB, more than the window: ``EVENT``
       shows ``sync_lost`` and ``realign``. The frame open at the realignment
       ends with ``tlast`` and the truncated and unsynchronized flags and is
       shorter than a frame. The realignment frame has the slip flag, exactly
       ``frame_beats`` beats, no erased bit, starts at a sync mark of the
       transmitted bits, and the frames after it carry no flag. No bit away
       from the jump is in error; bit-true replay
     - realignment after sync loss (*Sync and framing*)
   * - ``settings_held``
     - during a read, each of ``FE_QUIET``, ``TARGET``, ``SOVA``, ``SYNC_PATTERN``,
       ``SYNC_MASK``, ``FRAME_CTRL`` and ``FRAME_LEN`` is written with every
       writable bit inverted, with its own value and with one byte strobe. All
       three writes must end with PSLVERR and leave the register unchanged,
       and the stream must keep its grid with no flag. With the beam disabled
       the same inverted write must end with OKAY and read back, and the value
       is then put back; bit-true replay
     - settings held while beams run
   * - ``quiet_weak``
     - ``FE_QUIET`` reads its reset value after power-on and is then set to the
       levels 380 and 410 with the beam disabled. A 12,000-bit channel at 58 %
       of the nominal amplitude and 30 dB (short levels of about 300 to 380)
       starts with the read. ``defect_o`` must rise within 200 cycles and stay
       high to bit 5,000 with both codes unchanged, ``STATUS`` must show defect
       and dropout and ``CNT_DEFECTS`` must be 1. Two writes of ``FE_QUIET``
       (all bits, one byte) must end with PSLVERR and leave it unchanged. The
       beam is then disabled, the reset levels are written and the beam is
       enabled again: from 400 cycles later to the end ``defect_o`` must stay
       low, and at least one frame must match the transmitted bits; bit-true
       replay
     - no signal in *Front-end control* at levels other than the reset values,
       settings held while beams run
   * - ``quiet_low``
     - ``FE_QUIET`` is set to the levels 80 and 510 with the beam disabled, and
       a 1,000-bit dropout to 10 % at 32 dB is read (``dropout_sync`` timing).
       A dropout taken for silence would hold until the end, because no track
       reaches 510. The writes of ``quiet_weak`` during the read must end with
       PSLVERR. The checks of ``dropout_sync`` apply: grid kept, no sync loss,
       every loop within the recovery rule and no slip, first sync within 3,000
       bits, ``FE_QUIET`` unchanged at the end; bit-true replay
     - no signal in *Front-end control*, defect recovery within 100 bits
   * - ``slip_early``, ``slip_late``
     - the waveform jumps by 4 bits, the window edge: exactly one frame has the
       slip flag, it sits 1,024 plus or minus 4 bits after the frame before it,
       an early slip ends the frame before with 4 erased fill bits, a late slip
       adds 4 to ``CNT_DROPPED_BITS``, ``CNT_SLIPS`` is 1 and ``EVENT.slip``
       set, and no bit away from the jump is in error
     - early and late slips, "framer delay line"
   * - ``dropout_campaign``
     - seeded dropouts of 200 to 5,000 bits falling to 10 % amplitude, at
       26 dB and 1 % frequency offset unless the plusargs say otherwise: every
       dropout is judged by the recovery measurement, the misses are listed
       with seed, start, length, offset and the failed checks, at least 95 %
       must recover, the frames keep the sync grid and sync is never lost. CI
       runs 2 dropouts, and ``make campaign`` runs the full campaign.
     - defect recovery within 100 bits, "soft-onset snapshot"
   * - ``dropout_delay_4x``, ``dropout_delay_8x``
     - dropouts to 10 % of 200 to 5,000 bits with 16-bit edges, each 2,200 to 3,500
       bits after the one before, from bit 4,500 of the model channel at +1 % and 26 dB
       (28 dB at 8x). Four are drawn (``+dropouts``), and eight at 8x and in the uniform
       run. t0 is the first wave line whose two samples both lie at full depth,
       taken from the bit clock of the channel. ``defect_o`` must be high in every cycle
       from t0 + 32 at 4x (t0 + 64 at 8x) to the last line at full depth. The 4x test also
       runs at 23 dB and -1.37 % with uniform run lengths (``+runs=uniform``), with
       dropouts to silence (``+depth=0``) and at 20 dB
     - Detection delay in *Front-end control*
   * - ``drop_edge_4x``, ``drop_edge_8x``
     - eight dropouts to 10 % (``+depth``) of 200 bits with a sharp edge (``+onset``, 0 by
       default), 1,400 bits apart from bit 3,000 plus ``+phase`` of a bit, at 20 dB
       (``+snr_db``), on max-entropic or uniform runs (``+runs``). The seeds and phases are
       the latest of the bit-true sweep ``dv/model/drop_sweep.py``. ``defect_o`` must be
       high from t0 + 32 at 4x (t0 + 64 at 8x) to the last line at full depth, and must
       rise in every dropout. Each hold's end and any hold that starts between the
       dropouts are listed
     - Detection delay in *Front-end control*
   * - ``level_drop_case``
     - the level drop above on the case named by ``+case`` (``+mode`` 1 for 8x), for the
       falls of the bit-true sweep whose single hold comes late or in two parts
     - Dropout and Register defaults in *Front-end control*
   * - ``acquire``
     - a channel at ``+freq_offset`` (2 % by default), 26 dB, random phase and
       2,048-bit frames at 4x or 8x (``+mode``), with its first sync mark
       drawn from bits 32 to 2,047, so that some seeds place it just after
       lock: the first frame that matches the transmitted bits must start
       within 3,000 bits and the grid must hold. Run by ``make acquire`` only.
     - first sync within 3,000 bits
   * - ``acq_cal``
     - a channel at ``+freq_offset`` (2 % by default), 26 dB, random phase and 2,048-bit
       frames at 4x or 8x (``+mode``), 6,000 bits, with acquisition alone under the
       calibration sequencer from the first sample. ``CAL_STATUS`` must end with ``done``
       and no failed beam, ``CAL_RESULT[0]`` must read 0, the poll of ``STATUS`` before
       the first one that shows phase lock must come by bit 820 of the count, the first
       frame that matches the transmitted bits must start within 3,000 bits and the grid
       must hold; bit-true replay. ``tests.txt`` runs it at +1.58 % from a sinc with a
       cutoff of 0.6 of the bit rate (``+sinc_cutoff``), with ``TIM_SETTLE`` 0x0000_4061
     - *Calibration sequencer* Acquisition, first sync within 3,000 bits
   * - ``weak_enable_4x``, ``weak_enable_8x``, ``noise_enable_4x``, ``noise_enable_8x``
     - a 26 dB channel at an offset drawn within +-2 % starts with the track at 10 % of its
       amplitude, back at full amplitude at a bit drawn from 200 to 700, or with the
       channel's noise alone and the track back at a bit drawn from 300 to 3,000. The beam
       is enabled at wave line 100 with the reset settings, LMS on. The first frame that
       matches the transmitted bits must start within 3,000 bits of the return. From it
       on, every full frame is compared at the transmitted mark nearest to where the BER
       meter places it. It must start exactly on that mark and hold at most one unerased
       error in its 1,024 bits, and every mark must have its frame. Each runs on two
       seeds
     - first sync within 3,000 bits, Beam enables and start-up
   * - ``acq20_4x_plus2``, ``acq20_4x_minus2``, ``acq20_8x_plus2``, ``acq20_8x_minus2``
     - a 20 dB channel at +2 % or -2 % with random phase and 2,048-bit frames whose first
       mark is at bit 960 (``top_acq20_*.json``). The bank that ``dv/model/preeq_bank.py``
       designs for the case is written to ``PEQ_SHADOW`` and swapped in with cutoff code 8
       before the beam is enabled, in the start-up order of the interface specification.
       Frequency and phase lock are printed from polls of ``STATUS``. Phase lock must come,
       the first frame must start within 3,000 bits and the grid must hold; bit-true replay
     - first sync within 3,000 bits at 20 dB
   * - ``noise_acq_4x_plus2``, ``noise_acq_4x_minus2``, ``noise_acq_8x_plus2``,
       ``noise_acq_8x_minus2``
     - 4,000 bits of the noise of ``noise_only`` and then a 26 dB channel at +2 % or -2 %
       with random phase and 2,048-bit frames whose first mark is at bit 960, so that the
       next mark (bit 3,008) is too late. No lock on the noise, ``FREQ`` at the end of the
       noise is printed, phase lock and the first frame within 3,000 bits of the signal,
       grid kept, detection latency constant at ``BUILD.detect_latency``; bit-true replay
     - first sync within 3,000 bits, "frequency lock on noise" (pull-in after noise)
   * - ``noise_acq_4x_plus2 +seed=5``, ``noise_acq_8x_plus2 +seed=6``
     - the checks of ``noise_acq_*`` on two seeds whose signal alone (``+noise_bits=0``)
       gives its first frame at the mark at bit 960
     - first sync within 3,000 bits after noise
   * - ``bank_swap_4x``, ``bank_swap_8x``
     - during a read two swaps bring in banks that differ from the pass-through bank in
       taps 0 to 3, 8, 9, 16, 17, 31 and 32, the first with cutoff 9 and ``afe_latency``
       equal to the AFE model's latency (4 at 4x, 24 at 8x). ``STATUS`` bank and pending,
       the cutoff at the port and in ``CODES``, ``PEQ_ACTIVE`` and ``PEQ_SHADOW`` after each
       swap. A ``CTRL.mode`` write with no swap leaves the active mode for 2,000 cycles. No
       slip, truncated or unsynchronized frame, grid kept; bit-true replay, which places
       the first pair equalized with each bank
     - bank swap under traffic, "cutoff and coefficients swap apart", ``CTRL.mode`` with no
       swap
   * - ``mode_pending``
     - ``mode_change`` from 4x to 8x with ``afe_latency`` 40 and a swap to cutoff 9 written
       before ``CTRL.mode``. The register bank port must show the ``CTRL`` write executed
       at least one cycle before the swap takes effect, and the swap must then apply 8x;
       first 8x frame within 3,000 bits, unflagged, grid kept; bit-true replay
     - ``CTRL.mode`` written while a swap is pending
   * - ``sync_tolerance``
     - the channel writes every mark with bits 7 to 9 inverted. Six spans of 13,000
       cycles, each after a beam disable and enable: ``err_tol`` 3 finds the marks, 2 finds
       none (no count, at most the closing beat), a ``SYNC_MASK`` over the three bits with
       ``err_tol`` 0 finds them, ``sync_len`` 16 with the last 16 bits of the mark gives
       frames that start 16 bits into each mark, ``sync_len`` 0 finds none, and
       ``sync_len`` 40 finds the marks as 32 does. Every full frame starts where its span
       says, from ``channel.sync``; bit-true replay
     - sync pattern, mask, error tolerance and length (*Sync and framing*)
   * - ``event_strobes``
     - in silence from reset: ``defect_start`` and ``CNT_DEFECTS``; after a beam disable
       and enable in silence the codes take ``FE_INIT`` (gain 0x64, offset -5) and keep it
       for 400 cycles; ``PEQ_SWAP`` with the
       swap bit in an unstrobed byte makes no swap, byte 1 alone stores code 9, and the
       swap bit alone swaps with the stored code; ``irq_o`` rises within 1 clk + 3 pclk
       of the ``EVENT_EN`` write executed at the register bank port, ``IRQ_STATUS`` shows
       beam 0, a W1C and a ``CNT_CLEAR`` in unstrobed bytes change nothing, with the
       strobe they clear and ``irq_o`` falls in time; a second silence after signal
       raises the event again, and ``irq_o`` follows ``EVENT_EN``
     - action bits and byte strobes, interrupt timing, initial codes at a flush
   * - ``read_run2``
     - ``TARGET`` with ``min_run3`` clear (PR(3,4,4,3), minimum run 2) written with the beam
       disabled, and a 30 dB channel with minimum run 2 and 1,024-bit frames: the checks of
       ``read_4x`` and no run shorter than 2 bits; bit-true replay
     - programmable targets, trellis pruned for minimum run 2
   * - ``counters``
     - a 30 dB channel with two dropouts to silence, each over two marks, and a late slip
       of 3 bits (``top_counters.json``). Before the channel ends the beam counters must
       read 4 missed syncs, 1 slip, 3 dropped bits, 0 lost beats and 2 defects, and
       ``CNT_SYNC_FOUND`` the number of marks before bit 13,300 less the 4 missed.
       ``CNT_CLEAR`` with one bit at a time, bits 0 to 5 in turn, clears exactly the
       counters up to that bit
     - beam counters and ``CNT_CLEAR``
   * - ``late_signal_init``
     - ``late_signal`` with ``FE_INIT`` gain 0x64 and offset -5 loaded by the flush that
       enables the beam: the codes hold ``FE_INIT`` through 4,000 cycles of silence with
       ``defect_o`` high from cycle 100. After the restart on the signal ``defect_o`` may
       rise at most once (a drift hold, bounded by its budget), the first frame must start
       within 3,000 bits, with no slip, truncation or overflow and the grid kept; bit-true
       replay
     - no signal and restart in *Front-end control*, hold budgets, start-up from a distant
       code
   * - ``nco_wrap_8x``
     - ``nco_wrap`` at 8x: one strobe every four cycles and a whole-sample remainder over
       8,000 cycles; bit-true replay
     - NCO wraps at a strobe boundary
   * - ``fade_8x``
     - at 8x, -1 % and 26 dB the level fades to 40 % over 2,000 bits from bit 5,000,
       stays for 1,000 bits and returns over 2,000 bits. ``STATUS.offtrack`` must be seen
       and ``EVENT.defect_start`` set, and the unerased errors must pass the fade error
       check below; bit-true replay
     - "defects judged on the input-referred level" at 8x, no unerased burst in a fade
   * - ``fade_4x``
     - ``fade_8x`` at 4x (``top_fade_4x.json``)
     - the same at 4x
   * - ``fade_slow_20db``
     - at 4x, +1 % and 20 dB the level fades to 40 % over 4,000 bits from bit 5,000,
       stays for 2,000 bits and returns over 4,000 bits (``top_fade_slow_20db.json``),
       with the checks of ``fade_8x``
     - a slow fade at the lowest SNR of the defect detector
   * - ``fade_slow_20db_8x``
     - ``fade_slow_20db`` at 8x and -1 % (``top_fade_slow_20db_8x.json``), with
       ``+designed_bank=1``, because the pass-through bank does not lock at 8x and 20 dB
     - the same at 8x
   * - ``fade_seeds_4x``, ``fade_seeds_8x``
     - ``fade_4x`` on channel seeds 93452 and 1111 and ``fade_8x`` on seeds 1111 and 2222,
       with the checks of ``fade_slow_plus2``
     - the fade rule on further noise and data
   * - ``fade_slow_plus2``, ``fade_slow_minus2``
     - at 4x, 20 dB and +2 % or -2 % the level fades to 40 % over 4,000 bits from bit 5,000,
       stays for 1,000 bits and returns over 4,000 bits. ``STATUS`` must show frequency and
       phase lock when the fade starts, and every change of its lock, sync and defect fields
       up to 1,000 bits after the fade is printed by transmitted bit. Then the checks of
       ``fade_8x``
     - the fade rule at the largest offsets and the lowest SNR
   * - ``fade_edge_20db``
     - ``fade_4x`` at 20 dB, with edges of 2,000 bits, the shortest that the rule covers, and
       the checks of ``fade_slow_plus2``
     - the fade rule at its shortest edges and lowest SNR
   * - ``fade_8x_20db``
     - ``fade_8x`` at 20 dB, with the checks of ``fade_slow_plus2``
     - the fade rule at 8x and the lowest SNR
   * - ``fade_4x_20db``, ``fade_8x_minus17``
     - a fade to 40 % with edges of 2,250 bits and 1,400 bits at full depth from bit 7,825,
       at 4x, 20 dB and +0.5 % with a bank designed for the channel, and at 8x, 26 dB and
       -1.7 % with the reset bank, with the checks of ``fade_slow_plus2``. The 4x case
       runs on seeds 4, 5 and 6
     - the fade rule at 4x and 20 dB, and at 8x and 26 dB near the largest offset
   * - ``fade_baseline_loops_off``
     - ``FE_CTRL`` with ``gain_en`` and ``offset_en`` 0, ``TIM_CTRL.timing_en`` 0 and
       ``SOVA.fade_level`` 1, below the error average of any noisy signal. A 26 dB channel
       without frequency offset (``+phase`` sets its phase) starts, and the beam is
       enabled 200 lines later. The gain code then equals the baseline, so no bit whose
       hard decision is right may be erased, from the first frame to 200 bits before the
       end. Frames are placed by their hard decisions, because a frame erased whole gives
       the BER meter nothing to align
     - Faded spans, the baseline is the gain code on the good signal
   * - ``read_bp_4x``, ``read_bp_8x``
     - ``read_4x`` and ``read_8x`` with ``tready`` high 40 and 60 % of cycles and stalls of
       3,000 and 5,000 cycles; bit-true replay with the tready trace
     - AXI4-Stream rules under backpressure short of overflow
   * - ``long_run_8x``, ``long_run_8x_minus2``
     - ``long_run`` at 8x, +2 % and -2 %, 8,000 bits; bit-true replay
     - longest allowed run at the largest offset
   * - ``clear_levels``
     - six sets of ``FE_DROPOUT``, ``FE_OFFTRACK`` and ``FE_DEFECT`` fields with beam 0
       disabled, among them hysteresis at and above the threshold and windows and
       ``drift_hold_limit`` of 0. The clear level and hold limit registers of the front end
       must equal the formulas of its unit specification. Not runnable on the netlist
     - clear levels and hold limit in *Front-end control*
   * - ``fe_init_in_hold_gain``, ``fe_init_in_hold_offset``
     - ``FE_INIT`` holds the codes 150 and 12, away from the settled codes, and a 26 dB
       channel drops out to 10 % from bit 5,000 for 3,000 bits. 200 cycles into the hold
       ``FE_CTRL`` is written with ``gain_en`` (or ``offset_en``) 0. From 16 cycles after
       the write to the end of the hold, the code of the disabled loop must equal its
       ``FE_INIT`` code and the other code must not move, and the run must end without
       an assertion
     - Gain loop in *Front-end control*, a disabled loop follows ``FE_INIT`` and ranks
       above the hold
   * - ``sync_lost_grid``
     - ``FRAME_CTRL.loss_limit`` 0 and a 30 dB channel whose marks 4 to 7 are inverted
       (``top_sync_lost_grid.json``). A limit of 0 acts as 1, so the frame after the one at
       mark 3 must carry the unsynchronized flag. No frame before mark 4 and none from mark 9
       on may carry the slip, unsynchronized or truncated flag, frames keep the grid except
       at slip frames, no bit is in error, and ``EVENT`` has ``sync_lost`` and ``realign``.
       Between the losses the search also realigns on false marks 12 bits from the inverted
       ones, which the bit-true replay covers. ``CNT_SYNC_MISSED``, preloaded with
       0xFFFF_FFFF, must keep that value (on the netlist, which is not preloaded, it must
       not be 0)
     - loss limit, counter saturation
   * - ``lock_loss_jump_4x``, ``lock_loss_jump_8x``
     - at 26 dB the read-back jumps by half a bit at bit 6,000, later at 4x and +1 %
       (``top_lock_loss_jump_4x.json``) and earlier at 8x and -1 %
       (``top_lock_loss_jump_8x.json``). ``TIM_TRACK.reacq_level`` is 34 with the other
       ``TIM_TRACK`` fields at reset (``+reacq_confirm=1`` sets that field), and ``SOVA.guard_pre`` is 63, which a beam that sets the
       level needs. ``lock_loss_jump_4x``
       also runs on channel seed 11, where the loop pulls the phase back without leaving
       ``TRACK``. The lock loss checks below; bit-true replay
     - a half-bit phase jump, erasure and realignment after it
   * - ``lock_loss_step_4x``, ``lock_loss_step_8x``
     - at 26 dB the bit rate steps at bit 6,000 from +0.5 % to -1 % at 4x
       (``top_lock_loss_step_4x.json``) and from -0.5 % to +1 % at 8x
       (``top_lock_loss_step_8x.json``), with the settings of ``lock_loss_jump_4x``.
       ``lock_loss_step_8x`` also runs on channel seed 11, where the slip exceeds the
       window and the stream realigns only after a sync loss. The
       TRACK gains follow at most about 0.35 % (a proportional correction of 1/32 of an
       error of half a bit at 0.22 crossings per bit), so the step is outside their
       tracking range. The lock loss checks below; bit-true replay
     - exit from ``TRACK`` within the span of *NCO, interpolator and timing loop*, section
       Loop state
   * - ``lock_loss_late_step_4x``, ``lock_loss_late_jump_4x``, ``lock_loss_late_step_8x``,
       ``lock_loss_late_jump_8x``
     - at 26 dB and +0.5 % the bit rate steps to -1 %, or the read-back jumps by half a
       bit, at bit 9,000 (``top_lock_loss_late_*.json``). ``TIM_TRACK`` starts with
       ``reacq_level`` 0 and gets the level 34 at bit 4,000, after lock (``+level_bit``),
       and ``SOVA.guard_pre`` is 63. ``+channel`` names another case, such as
       ``top_reacq_step_4x_uniform`` with run lengths drawn uniformly from 3 to 9 bits.
       The lock loss checks below; bit-true replay
     - every bit from the event to the end of the span correct or erased (*Beam datapath*,
       Error level without crosstalk)
   * - ``hf_rstep_rdc1_4x``
     - the settings of ``lock_loss_late_step_4x`` with ``reacq_confirm`` set, on a 2 % step
       from +0.5 % to -1.5 % at bit 9,000 (``top_hf_rstep_rdc1_4x.json``). The lock loss
       checks below; bit-true replay
     - every bit from the step to the end of the span correct or erased, realignment within
       four marks of the relock (*Head frequency*, Recovery after a common speed step)

The lock loss checks judge a run against the timing event that the channel model lists
with its transmitted bit and waveform line. ``STATUS`` is polled from 64 lines before the
event to the end of the waveform. Phase and frequency lock must be set at the first poll,
every change of the lock, sync and defect fields is printed, and the first fall and the
last rise of ``phase_lock`` are converted to transmitted bits with the bit clock after the
event.

* The loss of lock is taken at the jump, or at the bit at which the step alone has moved
  the read-back half a bit against the bit clock before it. After a step, ``phase_lock``
  must fall within ``7 C / (2 - 3 ph_exit_thr / (64 s))`` bits of the loss, where ``C`` is
  the ``TRACK`` ceiling and ``s`` the samples per bit. At 4x this is the span of the
  timing unit specification (434 bits with the reset values), and at 8x the same
  derivation with an error spread over 8 samples.
* A half-bit jump puts the error near half a bit, which no legal exit threshold passes, so
  the counter falls by 2 at every used crossing until the loop has pulled the phase back.
  The specification bounds no exit for this case. The loop may stay in ``TRACK`` and slip
  by at most one bit. An exit, if there is one, must come within the span above, counted
  from the jump.
* ``phase_lock`` must be set again at the end of the run.
* Every frame is compared with the transmitted bits from the mark that the ECC would
  align it to, the transmitted mark nearest to where the BER meter places the frame (or
  the mark after that of the frame before, when the meter cannot place it). From the event
  to the end of the realigned frame below, where the reacquisition span must have closed,
  no bit may be in error unless it is erased, and the frame of every mark in that span must
  reach the stream. Errors after it are printed and not judged.
* A full frame that holds a bit of that span and that the BER meter places off its own mark
  must carry the slip or the unsynchronized flag. The erased runs of the span are printed.
* Every full frame before the event starts exactly on the next mark with no slip,
  unsynchronized or truncated flag. The stream is realigned at the first full frame that
  starts exactly on a mark, at or after the first mark transmitted after ``phase_lock``
  rose again (after the event, when it never fell). It carries neither the
  unsynchronized nor the truncated flag and may carry the slip flag. It must be that first
  mark after a jump that left ``TRACK``, at most the mark after it when the loop stayed in
  ``TRACK`` (the mark can pass while the tracking gains still pull the phase), and at most
  ``FRAME_CTRL.loss_limit`` (4) marks later after a step, whose slip can exceed the window
  and needs a sync loss. Every later full frame starts on the next mark with no flag.

The fade error check applies the rule of the interface specification, section Faded
spans, from the first bit of the fade in the channel model to 1,000 bits after its end.
Each frame is placed where the BER meter aligned it, and a frame that the meter cannot
align is placed on the grid of the frame before it. An error is a bit that is not erased
and differs from the transmitted bit. Two such errors 64 bits or less apart fail the
test, and every cluster of them is printed with its first and last bit. A gap of 64 or
more transmitted bits of the span that no frame delivers also fails the test, because
the check cannot see into it.

In every test of the rows from ``noise_acq_4x_plus2`` on, a check on every bus clock
also requires ``pready_o`` to be high only in an access phase, and ``prdata_o`` and
``pslverr_o`` to be zero whenever ``pready_o`` is low. The reads among them (``noise_acq_*``,
``bank_swap_*``, ``read_bp_*``, ``long_run_8x*`` and ``read_run2``) also check the runs of
the stream. Inside a frame, every run that has a transition on both sides and no erased bit
must be at least the minimum run long. ``noise_acq_*`` takes ``+noise_bits`` (4,000 by
default), and 0 runs the signal alone for comparison.

Campaign and acquisition runs
-----------------------------

Two Makefile targets run outside CI on the compiled testbenches in
``build/test``. They build a testbench that is missing, and they use one that
is already built as it is, so it must be rebuilt after a change of the RTL or
the testbench.

``make campaign`` runs ``dropout_campaign`` in chunks of
``CAMPAIGN_CHUNK`` dropouts (8 by default), each chunk a separate run of the
binary with its own seed and a frequency offset drawn uniformly from -2 % to
+2 %, ``CAMPAIGN_JOBS`` runs at a time, until ``CAMPAIGN_DROPOUTS`` (200)
dropouts have been placed. ``CAMPAIGN_MODE=8x`` runs at 8x. It prints every
miss and the totals, and it fails when more than 5 % of the dropouts miss,
when fewer dropouts were placed than asked for, or when a chunk gives no
summary or fails a check other than recovery.

``make acquire`` runs ``acquire`` for ``ACQUIRE_SEEDS`` seeds (20) at +2 %
and -2 %, at 4x and at 8x, each configuration with seeds of its own, and
``cal_acquire`` of the four-beam testbench for the same seeds with the 26 dB
channels ``top4_acq_plus2.json`` and ``top4_acq_minus2.json``
(``+cal_cases=top4_acq``), which give two beams per sign and seed. The
four-beam channels keep the channel model's placement of the first mark in
the second half of the first frame. It also runs the eight ``xtalk_acq_*``
tests for the same number of seeds, and prints their worst and mean first
``TRACK`` bit beside the first-sync figures. ``--builds xtalk`` runs these
alone. It prints the worst and mean first-sync bit per build, mode and
sign, and it fails when any run is above 3,000 bits, gives no figure or fails
any other check of its test, and it names each failed run with its first error.

Gate-level check
----------------

``make gate`` runs outside CI on the ``nrc_rdc1`` netlist that ``make synth``
writes (``1_2_yosys.v``), and it runs ``make synth`` first when that netlist is
missing. Its steps run in the order below, and the first step that fails stops
the target.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - step
     - check
   * - set and reset ties
     - Yosys reads the netlist with the ASAP7 cells as black boxes, flattens it
       and counts the ``DFFASRHQNx1_ASAP7_75t_R`` instances whose ``RESETN`` or
       ``SETN`` is tied high, by a ``TIEHIx1`` cell or a constant. Every
       instance must have one of the two tied high.
   * - flip-flop models
     - Icarus runs the platform Verilog model of ``DFFASRHQNx1_ASAP7_75t_R``
       beside its Liberty function as Yosys reads it, over 100,000 random steps
       of ``D``, ``CLK``, ``RESETN`` and ``SETN`` (``tb_nrc_flop_models``). The
       two outputs must agree wherever both are known, and at least 10,000
       compared steps must have both pins low.
   * - reset from X
     - Icarus runs the netlist with the platform Verilog cell models
       (``tb_nrc_rdc1_gate``). Both resets are released after 16 core clocks
       from an unknown state. From 8 bus clocks later every control output must
       be known, and ID and every global register that ``nrc_regs.h`` gives a
       reset value must read that value.
   * - ``top/read_4x``
     - Yosys flattens the netlist into the cell functions of the ASAP7 Liberty
       files, keeping the register bank as a module, and Verilator runs
       ``read_4x`` of the top-level testbench on it (``dv/top/tb_gate.f``), with
       the seed that ``dv/run_tests.py`` gives the RTL run and the bit-true
       replay.

``DFFASRHQNx1_ASAP7_75t_R`` is the only ASAP7 flip-flop with both an
asynchronous set and reset, and synthesis maps every flip-flop with an
asynchronous reset to it, tying the unused pin high. The Liberty function keeps
the inverted state ``IQN``, clears it while ``SETN`` is low, presets it while
``RESETN`` is low and gives ``clear_preset_var1 : L`` for both low. The UDP of
the Verilog model also clears ``IQN`` while ``SETN`` is low, whatever
``RESETN`` is, so in both models ``SETN`` wins and ``QN`` is low. Yosys 0.69
builds the same priority from ``clear_preset_var1``, which the flip-flop model
step confirms. In the netlist the case cannot arise anyway, because the tie step
finds one of the two pins tied high on every instance.

Planted faults
~~~~~~~~~~~~~~

``dv/gate/faults.tsv`` holds deliberate test faults for the gate-level check.
``make gate GATE_FAULT=<name>`` has ``dv/gate/fault.py`` apply one of them to a
copy of the netlist in ``build/gate-fault/<name>`` and runs every step of ``make
gate`` on the copy. The netlist of ``make synth`` is never changed. The script
finds the cell by its module and instance name, and it fails when the cell, the
pin or the expected cell type is not found, so a fault that no longer fits a
later netlist stops the run and is never skipped. ``make gate-faults`` runs
every row and fails unless each fault fails the check that its row names, and
only a failure that the testbench reports counts (an ``ERROR`` line of its
checks, or ``TEST FAILED`` from its cycle watchdog). A build error, a crash or
the wall-clock limit of the Verilator run is not a detection. For a
``top/read_4x`` row the Icarus check must pass first, so that the Verilator run
takes place.

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - fault
     - change in the copy
     - check that must fail
   * - ``frame_len_reset``
     - ``RESETN`` of ``frame_len_q[0]`` in ``nrc_regbank`` tied to 1, so FRAME_LEN
       bit 0 is never reset
     - reset from X
   * - ``llr_inverted``
     - the ``OAI21x1`` cell that loads LLR bit 0 of ``bit_o`` in
       ``nrc_sova_output`` replaced by an ``OA21x2``, which inverts that bit
     - ``top/read_4x``

Results
~~~~~~~

The figures below come from one ``make gate`` and one ``make gate-faults`` on
an earlier netlist of ``nrc_rdc1`` (257,736 cells, worst slack +262.5 ps at the
slow corner after ``make synth``, which took 12 min 10 s). The machine had 8
cores and 23 GB and was shared with other jobs, so the times are only a guide.

.. list-table:: ``make gate``
   :header-rows: 1
   :widths: 22 48 15 15

   * - step
     - result
     - time
     - peak memory
   * - set and reset ties
     - 18,019 ``DFFASRHQNx1`` instances, ``SETN`` tied high on 17,814 and
       ``RESETN`` on 205, none with both pins free
     - 1 min
     - 2.4 GB
   * - flip-flop models
     - 99,994 steps compared, 24,996 of them with both pins low, no mismatch
     - 1 s
     -
   * - reset from X
     - every control output known after reset, ID and 24 global registers
       read their reset values
     - 12 min
     - 3.1 GB
   * - ``top/read_4x``
     - ``TEST PASSED``, bit-true replay equal over 24,757 cycles and 717
       beats, no bit error in 11,264 bits
     - flatten 300 s, build 1,347 s, run 162 s
     - 10.8 GB (Verilator)
   * - whole target
     - pass
     - 42 min 31 s
     - 10.8 GB

.. list-table:: ``make gate-faults``
   :header-rows: 1
   :widths: 22 58 20

   * - fault
     - result
     - time
   * - ``frame_len_reset``
     - failed in reset from X, FRAME_LEN read ``0000004X`` against
       ``00000040``
     - 426 s
   * - ``llr_inverted``
     - passed reset from X, then failed in ``top/read_4x``. The bit-true
       replay differed from beat 0 on (LLR -23 seen, -24 expected), and the
       stream check found LLRs of -32.
     - 498 s, of which 55 s in Verilator
   * - whole target
     - pass
     - 15 min 24 s, 3.1 GB

The Verilator model of the ``llr_inverted`` copy was built by an earlier run of
``make gate-faults`` (flatten 216 s, build about 1,150 s, 10.8 GB), and the run
above reused it. That earlier run accepted only ``TEST FAILED`` as a detection,
so it reported the fault as missed, because under Verilator the testbench stops
at its ``$error`` before it prints ``TEST FAILED``.

Status
------

The table gives the result of every test of ``dv/top`` in the last ``make
test`` of ``.ci/run`` in a clean clone, built from ``dv/top/tb.f`` with
assertions on and run with the plusargs of ``dv/top/tests.txt``. In that run
400 of the 402 unit, top-level and model tests passed. ``top/fade_slow_20db``
failed as a known failure, and one model check of the no-signal levels failed
because it wrote the held register with every beam disabled after reset. The
check was corrected and passes on its own. A failing test stays in the list and
is named in ``dv/known_failures.txt``.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - test
     - result
     - note
   * - ``reg_reset``, ``reg_access`` and its variants, ``reg_swap_pending``,
       ``reset_core_mid``, ``reset_bus_mid``, ``reset_core_short``,
       ``reset_core_mid_8x``, ``reset_bus_mid_8x``
     - pass
     -
   * - ``read_4x``, ``read_8x``, ``acq_plus2``, ``acq_minus2``, ``acq_early_mark``,
       ``long_run``, ``long_run_minus2``, ``nco_wrap``, ``swap_traffic``,
       ``swap_cutoff``, ``mode_change``, ``mode_change_8x4``, ``late_signal``
     - pass
     - bit-true replay agrees in every cycle and beat
   * - ``dropout_sync``, ``dropout_5000``, ``dropout_lock``,
       ``dropout_long_run``, ``dropout_campaign``, ``dropout_low_centre``
     - pass
     - every loop within the recovery rule, no slip, replay agrees
   * - ``level_step``, ``centre_step``, ``sync_loss``, ``slip_early``,
       ``slip_late``, ``overflow``, ``overflow_8x``, ``settings_held``, ``dropout_loss_limit``,
       ``framer_clear``
     - pass
     -
   * - ``framer_clear_sweep``
     - pass
     - 32 beam disables under traffic, each closing its frame, replay agrees
   * - ``detect_latency_4x``, ``detect_latency_8x``
     - pass
     - L = 64 strobes in both modes, equal to ``BUILD.detect_latency``
   * - ``timing_latency_*`` (six tests)
     - pass
     - at most 11 cycles at 4x and 8x, 0 and +-2 %, every strobe alignment
   * - ``offtrack_mute``
     - pass
     - a drift hold runs into the off-track hold, within 2 x 32 x 16 + 8 cycles
   * - ``reset_release_slow``, ``reset_release_fast``, ``reset_release_near``
     - pass
     - an access in the first bus cycle after a core reset ended with OKAY in
       11 of 16 cases at ``+pclk_ratio=12`` and never at 0.37 or 1.3, where
       the first OKAY came 11 and 3 bus cycles after the release
   * - ``reset_values``, ``reset_stream``
     - pass
     -
   * - ``idle_after_reset``
     - pass
     -
   * - ``clear_levels``, ``sync_lost_grid``
     - pass
     - added after that run, and run with the rest of ``dv/top`` in a coverage build of
       the same tree with two jobs (0.4 s and 9.7 s). ``sync_lost_grid`` passed in a
       second build after its checks were corrected, and the bit-true replay agreed in
       both builds
   * - ``noise_acq_*`` (four tests) and the two extra seeds
     - pass
     - ``FREQ`` at the end of the noise stays inside the pull-in range (0x00000 to 0x1BDA8
       and 0xCC800 to 0xF537F); phase lock seen at signal bits 456 to 929, and every first
       frame at the mark at bit 960. Before the frequency detector took its residuals
       between crossings of the same direction, the register ran to the period clamp on
       noise and the two extra seeds found their first frame at bit 3,008
   * - ``acq20_*`` (four tests)
     - pass
     - frequency lock at bits 278 to 304, phase lock at bits 463 to 516, every first frame
       at the mark at bit 960; replay agrees
   * - ``bank_swap_4x``, ``bank_swap_8x``, ``mode_pending``, ``sync_tolerance``,
       ``nco_wrap_8x``, ``read_bp_4x``, ``read_bp_8x``, ``long_run_8x``,
       ``long_run_8x_minus2``, ``read_run2``
     - pass
     - bit-true replay agrees in every cycle and beat
   * - ``event_strobes``, ``counters``
     - pass
     -
   * - ``late_signal_init``
     - pass
     - one drift hold 615 cycles after the signal with the gain code at 140,
       ``drift_disable`` set, first frame at bit 1,631 (see the known issues); replay agrees
   * - ``fade_8x``
     - pass
     - off-track flagged, no unerased error from bit 5,000 to 11,000, two frames erased end
       to end and two frames with the slip flag in the fade; replay agrees
   * - ``fade_4x``
     - pass
     - off-track flagged, no unerased error from bit 5,000 to 11,000; replay agrees
   * - ``fade_slow_20db``
     - pass
     - one unerased error from bit 5,000 to 16,000 (bit 6,266), before the fade flag
       rises; replay agrees
   * - ``fade_slow_20db_8x``
     - pass
     - one unerased error from bit 5,000 to 16,000, 1,619 bits erased; replay agrees
   * - ``fade_seeds_4x``, ``fade_seeds_8x``, ``fade_slow_minus2``, ``fade_edge_20db``
     - pass
     - no two unerased errors within 64 bits; replay agrees
   * - ``fade_slow_plus2``
     - fail
     - three unerased errors from bit 13,446 to 13,539, after phase lock returns (see the
       known issues); replay agrees
   * - ``fade_8x_20db``
     - fail
     - two unerased errors 30 bits apart at about bits 6,735 and 6,765, before off-track is
       flagged (see the known issues); replay agrees
   * - ``qmon_pattern``, ``qmon_pattern_8x``
     - pass
     - 3,840 bits, 57 bit errors and 13 error events in eight frames at both ratios, equal
       to the stream and to the replay, ``invalid`` clear
   * - ``qmon_defect``
     - pass
     - 3,538 bits with 302 erased, 57 bit errors and 13 error events, ``invalid`` set
   * - ``qmon_pattern_run2``
     - pass
     - 3,840 bits, none erased, 38 bit errors and 10 error events, ``invalid`` clear (see
       the known issues for its margin to the dropout test)

The fade, quality monitor and ``acq20_*`` rows come from runs of the whole ``dv/top`` suite with
``python3 dv/run_tests.py --no-coverage``, not from ``.ci/run``. The rows of the fade rule
come from a run of the fade tests alone on the design with the fade flag, with the same
command.

The figures of ``make campaign``, ``make acquire`` and ``make accuracy`` are
given in the README with the target that measured them.

Stress tests
------------

The tests of ``dv/top/nrc_tb_stress.svh`` draw every choice from ``+seed``
(through ``+verilator+seed``, which the runner sets to the same value), so a
run is repeated exactly by its seed. Each reads a channel of its own at 4x with
512-bit frames and 30 dB SNR (``top_stress_bp.json``, ``top_stress_regs.json``,
``top_stress_reset.json``) and ends with the bit-true replay. In these tests
every output port must be known at every core clock edge and ``pready_o`` and
``pslverr_o`` at every bus clock edge, and the recovery bound after an enable,
a flush or a core reset is 6,318 cycles to the first accepted frame start,
which is the first sync at bit 3,000, the framer delay, the detection latency
and one beat at 2 cycles per bit. A frame start accepted within 222 cycles of
the enable was buffered before it and does not count.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - test
     - stimulus and checks
   * - ``stress_bp``
     - The sink runs through random phases until 20,000 input lines before
       the end of the channel (40,000 bits): ``tready`` always high, high in a
       random 5 to 95 % of cycles, toggling every cycle, bursts of stalls of 1
       to 60 cycles, a stall to just short of full (7,800 to 8,400 cycles)
       followed by ``tready`` in 2 to 5 % of cycles for 2,000 to 6,000 cycles,
       so that the buffer sits at the full mark, and long stalls. A long stall
       follows 1,700 cycles of free flow, which also let the rest of a frame cut
       by an earlier overflow be discarded, and lasts either 300 to 7,500 cycles,
       which must lose no beat, or
       9,200 to 16,000 cycles, which must lose beats and leave
       ``OUTBUF_LEVEL`` at 256 to 258 (the level counts the beats in flight
       and in the output register, see the output buffer unit specification).
       ``CNT_LOST_BEATS`` is read before and at the end of each long stall.
       Afterwards the frames are aligned to the transmitted bits. A frame must
       start exactly where the beats before it end unless it carries the
       overflow flag, a frame with the flag must stay on the frame grid, the
       beats missing at the flags must add up to ``CNT_LOST_BEATS``, the frames
       with the flag must be at least as many as the long stalls that lost
       beats (as many when no phase sat at the full mark), and
       ``EVENT.overflow`` must be set exactly when beats were lost.
   * - ``stress_regs``
     - The sink takes 70 to 100 % of cycles. Operations are drawn with gaps of
       up to 1,000 cycles until 16,000 input lines before the end of the
       channel (40,000 bits), and at least 10 must fit (``+operations``). The
       RW-I write and the swap are drawn twice as often as the others:

       * a flush: the beam is disabled, its stream must close the open frame
         with ``tlast`` and then stay silent, an RW-I write and a framer clear
         through ``FRAME_CTRL`` may follow and must be accepted, and the beam
         is enabled again. In a quarter of the flushes the stream is stalled for
         8,000 to 12,000 cycles before the disable and up to 300 cycles after
         it, so the disable meets a full buffer;
       * an RW-I write (``SYNC_PATTERN``, ``FRAME_LEN``, ``SOVA`` with random
         strobes or ``FE_QUIET``, each with its value in force) while the beam
         runs, which must end with PSLVERR and leave ``FRAME_LEN`` unchanged;
       * a write of ``PEQ_SHADOW[1]``, a swap with cutoff code 8 or 9 and a
         second write of ``PEQ_SHADOW[1]``. Each must end with PSLVERR exactly
         when it is executed in cycles *t* + 2 to *t* + 25 after a swap with a
         new cutoff code executed in cycle *t* (the pending span of the
         pre-equalizer unit specification with ``afe_latency`` 24);
       * ``LMS.lms_en`` or the gain and offset loop enables cleared for up to
         3,000 cycles;
       * a quality monitor start;
       * a calibration run (see below);
       * a random ``EVENT_EN`` and a W1C of random ``EVENT`` bits with random
         strobes;
       * ``CNT_CLEAR`` of random counters;
       * a write to an unmapped preset address, which must end with PSLVERR.

       The calibration run starts acquisition on beam 0, writes 1 to 5 of the
       owned registers ``LMS``, ``FE_CTRL``, ``CTRL``, ``PEQ_SHADOW[2]``,
       ``CAL_SETTLE`` and ``QM_CTRL``, sometimes ``CAL_CTRL`` without an
       action bit (OKAY), and aborts. ``CAL_STATUS`` must then show ``busy``
       clear and ``done`` or ``fail``. With ``done`` clear the run was busy up
       to the abort, so every owned write must have ended with PSLVERR.
       Otherwise the run ended on its own, and no owned write may be refused
       after one was accepted. Every owned register must read the value that
       the accepted writes give it. After every operation ``IRQ_STATUS`` and
       ``irq_o`` are checked against two reads of ``EVENT`` around them. Every
       write must be executed exactly once at the register bank, with a bus
       response that agrees with the bank's ``error_o``. The stream must not
       overflow unless a flush met a full buffer, phase lock must hold at the
       end, and the bit-true replay must agree. With ``+calibration=0`` a flush is drawn in place of the
       calibration run.
   * - ``stress_reset``
     - The sink takes 60 to 100 % of cycles. Four resets come at random
       cycles 200 to 3,200 cycles apart, each a core reset or a bus reset
       alone and each kind at least once, while a second thread reads ``ID``
       and ``STATUS`` and writes ``FE_INIT`` and ``EVENT_EN`` through the
       reset and its release. A core reset lasts 1 to 40 core cycles or a
       third of one, and half of them come after the stream has been stalled
       for up to 10,000 cycles, so some meet a full buffer. A bus reset lasts
       1 to 12 bus cycles or a third of one. Every access must end with OKAY,
       with PSLVERR and read data 0, or be abandoned by the bus reset, and
       ``ID`` must read its value. ``irq_o`` must be low one core clock and
       three bus clocks after a core reset is asserted, because every event
       register is cleared and the disabled beam raises no new event. After a
       core reset ``CTRL`` must read 0
       (retried while the reset epoch refuses it) and ``FE_INIT`` its reset
       value (its writes stop when the reset is asserted), the read is
       configured again and a frame must start within the recovery bound.
       After a bus reset ``CTRL`` and ``SYNC_PATTERN`` must keep their
       values, ``FE_INIT`` must hold the value of the last accepted write or
       of a write that the reset abandoned after it, and the stream must go
       on. From the last core reset to the end of the channel (32,000 bits)
       there must be at least 4 full frames and no overflow, truncated or
       unsynchronized frame, and the replay of the traces started in that
       reset must agree.

.. list-table:: Stress test results
   :header-rows: 1
   :widths: 26 10 64

   * - test
     - result
     - seeds run and remarks
   * - ``stress_bp``
     - pass
     - the runner's seed (21,328) and seeds 1 to 3. Seed 21,328 made 9 phases,
       a long stall without loss, 2 that overflowed (175 and 79 beats lost)
       and 1 phase at the full mark, and the replay agreed. Seed 1 first
       failed because the stall after an overflow began before the rest of
       the cut frame had been discarded, which the test now waits out
   * - ``stress_regs``
     - pass
     - the runner's seed (12,736). Before every loop was turned off in the
       calibration flush of the bit-true model, this seed and seeds 1, 2 and 5
       failed only in the replay, on the gain code in the cycle after each
       calibration start. Every other check passed, with 40 to 59 operations
       and up to 21 refusals as predicted
   * - ``stress_regs +calibration=0``
     - pass
     - the runner's seed (76,527) and seeds 1 to 3, 42 operations, 9 refusals
       and 2 flushes into a full buffer at the runner's seed
   * - ``stress_reset``
     - pass
     - the runner's seed (25,597) and seeds 1 to 6, among them core resets of
       a third of a cycle and core resets that met a stalled stream

The seeds other than the runner's ran on ``--no-coverage`` builds while the
tests were written, some before the last changes to the test. On those builds,
beside other jobs, the four runs take 40 to 90 s each.

Four-beam build
---------------

The testbench ``tb_top4`` (``dv/top4``) runs one ``nrc_rdc4`` with four AFE
models, four AXI4-Stream sinks and four stream checkers, one of each per beam.
It reuses the AFE model, the APB driver, the header lookup, the stream sink and
the stream checker of ``dv/top``. Each beam that reads gets its own waveform
from the channel model, run with seed ``+seed`` + 101 *b* for beam *b*
(``dv/tests/cases/top4_stream.json`` and ``top4_enable.json``, 512-bit frames
at 4x and an SNR of 30 dB). The tests are listed in ``dv/top4/tests.txt``.
Each has a cycle watchdog (200,000 core cycles unless the test sets its own
bound) and starts from random initial state.

The stream checkers ignore the first clock edge of the power-on reset. A reset
synchronizer that starts at 0 from random initial state gives the flops behind
it no reset edge, so in simulation they clear only at that edge. Every later
edge in reset is checked.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - test
     - stimulus and checks
   * - ``regs4``
     - Every beam window register of every beam is read after reset and
       compared with its reset value in the interface specification (live
       fields are checked for undefined bits only). ``BUILD`` must show 4
       beams, L = 64 and a framer delay of 47, and ``CTRL`` must reset to 0
       and read 0 in the enable bits of beams that are not built. Each
       beam in turn is silenced until its defect starts. Its ``EVENT``
       shows ``defect_start`` and its ``CNT_DEFECTS`` counts 1, while the other
       beams show neither. ``IRQ_STATUS`` and ``irq_o`` follow the beam's own
       ``EVENT_EN`` and ignore the other beams' enables, a W1C write clears
       only its own bits in its own beam, and ``CNT_CLEAR`` acts on its own
       beam only. The RW registers of all beams are written with random data
       and strobes and read back against a model of all four windows, and
       ``FE_INIT`` and one ``PEQ_SHADOW[k]`` are written in one beam at a time
       and read in all four. RO registers answer a write with PSLVERR. Windows
       0x5000 to 0xF000 and holes in the built windows answer PSLVERR with read
       data 0 and change no register of any beam. Finally ``CTRL.mode`` is set
       to 8x and beams 0 to 2 swap with their own cutoff codes. Only those
       beams show the 8x mode, the new bank, the new cutoff code at the port
       and in ``CODES``, and exchanged coefficient banks. Beam 3 keeps 4x, bank
       0 and cutoff 8. The framer is disabled after the reset check, before
       the beams are enabled, so the internal PRBS source raises no sync
       events and the bit-true replay compares the codes and defect flags of
       beams that must send no beat.
   * - ``stream4``
     - Beams 0, 1 and 3 read their own channel with ``tready`` high 100, 60
       and 45 percent of the time, and beam 2 gets no signal (80 percent).
       Every reading beam must deliver at least 4 full frames with no
       truncation or overflow, its first frame within 3,000 bits, every frame
       but the one open when the source ends matching its own transmitted bits
       (at most 1 error in 8 over the first 96 bits), frames on the sync grid,
       a non-zero ``CNT_SYNC_FOUND`` and ``defect_o`` low. No full frame may
       come within 1 error in 8 of any frame of another beam's source. The
       silent beam must hold gain 128 and offset 0 throughout, show
       ``defect_o``, the defect and dropout status, ``defect_start`` and a
       non-zero ``CNT_DEFECTS``, and every beat it sends must be fully erased.
   * - ``reset_core4``
     - All four beams read their own channel (``top4_reset.json``, 14,000
       bits). At cycle 8,000 the core reset alone is asserted for 20 cycles.
       In the reset every beam must drive codes 128, 0 and 8, ``defect_o`` and
       ``tvalid`` low, and a read must end with PSLVERR and data 0. A write to
       beam 3's ``EVENT_EN`` in the first bus cycle of the release must either
       complete with OKAY and read back or end with PSLVERR and leave the reset
       value. ``SYNC_PATTERN``, ``FRAME_LEN`` and the other beams' ``EVENT_EN``
       must read their reset values. After the settings are written again,
       every beam must deliver at least 4 full frames with no truncation or
       overflow, matching its own source on the sync grid.
   * - ``reset_bus4``
     - All four beams read their own channel (``top4_reset.json``) with
       ``EVENT_EN`` of beam *b* set to 0x10 + *b*. At cycle 8,000 writes to
       ``FE_INIT`` of beam 1 start, and the bus reset alone is asserted for 2
       to 6 bus clocks while they run. While it is asserted ``pready_o``,
       ``pslverr_o``, ``prdata_o`` and ``irq_o`` must be low (checked from its
       second edge in every test). A read of beam 2's ``EVENT_EN`` in the first
       bus cycle of the release must end with OKAY and 0x12. Every
       ``EVENT_EN``, ``CTRL``, ``SYNC_PATTERN`` and ``FRAME_LEN`` must keep its
       value, no ``CNT_SYNC_FOUND`` may have fallen, ``FE_INIT`` of beam 1 must
       hold 0x80 or a written value, and ``irq_o`` must be high when
       ``IRQ_STATUS`` is not 0. Every beam must pass the checks of ``stream4``
       with no slip or unsynchronized frame.
   * - ``reset_release4_slow``, ``reset_release4_fast``
     - the checks of ``reset_release_slow`` and ``reset_release_fast`` on
       ``nrc_rdc4``, with every beam running on the internal PRBS source
   * - ``reset_values4``
     - the checks of ``reset_values`` on ``nrc_rdc4``, with the four beam
       windows and every beam reading its own channel
       (``top4_reset_values.json``, 40,000 bits, 512-bit frames), at
       ``+pclk_ratio=1.3``
   * - ``qmon4``
     - Every beam reads the test pattern with its own flipped groups
       (``top4_qmon_beam0.json`` to ``top4_qmon_beam3.json``, none, the even
       frames, every frame and every third frame), and the monitor measures
       beam 2 through ``QM_CTRL.select``. The checks of ``qmon_pattern`` apply
       to the stream of beam 2, with the bit-true replay of all four beams.
       The same eight frames of every other beam must give another error
       count, so that a wrong selection cannot pass.
   * - ``lock_loss_jump4``, ``lock_loss_step4``
     - Four tracks at 4x, 26 dB and +0.5 %, with track rates differing by up to 0.1 %,
       each neighbour at -16 dB with skews from -8 to +3 bits and every beam's canceller
       subtracting and adapting. A channel skew of *s* bits gets the skew field
       -round(*s*), which centres the crosstalk on the canceller window
       (``top4_lock_loss_jump4.json``, ``top4_lock_loss_step4.json``, 512-bit frames).
       A refused canceller write fails the test, and the run goes on uncancelled. The
       timing loop has the settings of the ``xtalk_acq`` tests below, written by the same
       task of the testbench, with ``reacq_level`` 0, ``reacq_confirm`` 1 (the plusarg
       ``+reacq_confirm`` overrides it) and ``SOVA.guard_pre`` 63. At bit
       16,000 of track 1 the firmware sequence writes ``TIM_TRACK`` again with
       ``reacq_level`` 32. The plusargs ``+reacq_bit`` and ``+reacq_level`` override the
       bit and the level, and ``+reacq_bit=0`` leaves the level off. The testbench prints the error average of
       beam 1 in windows of 256 bits (``+average_window``). At bit 22,000, after the
       canceller has had 20,000 bits to converge, track 1 alone jumps by half a bit, or
       the bit rate of the whole head steps by -1.5 %, and the step case runs to bit
       84,000, past its exit span of 9,144 bits. The inner beam 1 passes the lock
       loss checks of ``lock_loss_jump_4x``, every stream passes the frame checks, and all
       four beams are replayed bit-true
   * - ``reacq_step_4x``, ``reacq_step_8x``, ``reacq_jump_4x``, ``reacq_jump_8x``
     - Every beam reads its own channel at +0.5 % and 26 dB without crosstalk
       (``top4_reacq_*.json``, 15,000 bits, 1,024-bit frames, seed 3 in
       ``reacq_step_4x``) at the reset
       settings, except ``SOVA.guard_pre`` 63 and ``TIM_TRACK.reacq_confirm``
       (``+reacq_confirm``, 1 in ``reacq_step_4x`` and ``reacq_jump_8x``, 0 in
       the others). Once the beams are locked, at bit 6,000 of beam 0,
       ``TIM_TRACK`` is written again with ``reacq_level`` 34. At bit 9,000
       the bit rate of every track steps to -1.0 %, or its phase jumps by half
       a bit. Every beam must have phase and frequency lock 64 lines before the
       event, and every bit from the event to the end of its realigned frame,
       found as in ``lock_loss_jump4``, must be correct or erased. A late
       realignment is printed and not judged, and a beam that never realigns
       is judged to the end of its channel. ``+xtalk_lock=1`` replaces the
. The step
       at 4x also runs on channel seeds 7 and 12 of the model channel with the
       level written at core cycle 8,000 and ``reacq_confirm`` 0. On each, one
       beam slips a bit in ``TRACK`` about 30 bits after the step while its
       LMS error stays near the locked level, so only the phase error test of
       the reacquisition flag opens its span in time
   * - ``dropout_delay_4x``, ``dropout_delay_8x``
     - Every beam reads its own model channel at -0.3 % and 28 dB
       (``top4_dropout_delay_*.json``, 16,000 bits) with dropouts to 10 % with
       16-bit edges of 300, 1,200, 200 and 500 bits from bits 4,500, 7,400,
       11,700 and 14,200, gaps of 2,300 to 3,100 bits. t0 is the first cycle
       whose pair on ``adc_i`` is at full depth, taken from the channel's timing
       and the AFE model's line count. ``defect_o``, sampled at the falling edge
       with the pair of the same cycle, must be high in every cycle from t0 + 32
       at 4x or t0 + 64 at 8x to the last pair at full depth
   * - ``fade_4x_20db``
     - Every beam reads the model channel ``top4_fade_4x_20db.json`` (4x, 20 dB,
       +0.52 %, 2,048-bit frames) with a fade to 40 % from bit 7,825 to bit
       14,019, with edges of 2,300 bits and 1,594 bits at full depth, and a
       17-tap Hamming-windowed sinc low-pass bank (cutoff 0.6 of the bit rate,
       unity gain at DC) swapped in before the enable. The check of the fade
       rule of ``fade_4x`` applies to each beam from the fade's start to bit
       1,000 after its end
   * - ``fade_4x_20db_uniform``
     - ``fade_4x_20db`` on ``top4_fade_4x_20db_uniform.json``, whose run lengths
       are drawn uniformly from 3 to 9 bits, so that the front end reads a level
       about 10 steps higher than on the max-entropic channel
   * - ``reset_stream4``
     - the checks of ``reset_stream`` on ``nrc_rdc4``. A core reset aimed at a
       waiting beat is made while a beat of any beam waits for ``tready``
   * - ``idle_after_reset4``
     - the checks of ``idle_after_reset`` on ``nrc_rdc4`` with every beam on
       its own channel (``top4_reset_values.json``), at ``+pclk_ratio=1.3``.
       After power-up beams 0 and 2 are enabled first, and beams 1 and 3 must
       stay idle beside them for 2,000 cycles
   * - ``beam_enable4``
     - All four beams read. Beam ``+disable_beam`` (1 by default) is disabled
       in ``CTRL.beam_en`` in mid-frame once it has sent 3 frames, and enabled
       again about 2,000 cycles later. While it is disabled its gain, offset
       and cutoff codes must be 128, 0 and 8 and ``defect_o`` low in every
       cycle, its registers stay readable and its sync state is search. Its
       open frame must be closed by a beat with ``tlast`` and an erased last
       bit, flagged truncated exactly when the frame is short, and no beat may
       follow more than 64 cycles after the disable. After the enable it must
       find sync again with a frame that has neither the slip nor the
       unsynchronized flag, and its frames must match its own source on the
       sync grid. The other beams must pass the checks of ``stream4``
       throughout, with at least 8 full frames each.
   * - ``settings_held4``
     - All four beams read. While they read, and then with each beam enabled
       alone, ``FE_QUIET``, ``TARGET``, ``SOVA``, ``SYNC_PATTERN``, ``SYNC_MASK``,
       ``FRAME_CTRL`` and ``FRAME_LEN`` are written with every writable bit
       inverted and with their own value in one byte. Every write must end
       with PSLVERR and leave the register unchanged, and the reading beams
       must pass the checks of ``stream4`` with no slip, unsynchronized or
       truncated frame. With every beam disabled the inverted write must end
       with OKAY and read back, and the value is then put back.
   * - ``xtc_regs4``
     - With every beam disabled, ``XTC_CTRL``, ``XTC_SKEW``, ``XTC_STATUS``
       and the taps of every beam are read after reset and compared with the
       interface specification. The taps of beam 0's lower and beam 3's upper
       neighbour, the slots past the last tap and other holes near the
       canceller offsets must end with PSLVERR, as must a write of
       ``XTC_STATUS``. Three rounds of random data and byte strobes go to
       ``XTC_CTRL``, ``XTC_SKEW`` and every tap, and all read back through a
       model of the writable bits (the skew field of a missing neighbour is
       reserved). During a calibration run every write of ``XTC_CTRL`` must end
       with PSLVERR while ``XTC_SKEW`` is written. An abort leaves
       ``subtract`` and ``adapt`` clear, and a run that ends sets both in every
       beam, with the taps unchanged. The bit-true replay of all four beams
       closes the test.

.. list-table:: Results of ``tb_top4``
   :header-rows: 1
   :widths: 25 15 60

   * - test
     - result
     - seeds run
   * - ``regs4``
     - pass
     - 1, 3, 7, 21 to 24 and the runner's seed 19945, with ``+pclk_ratio=1.3``
   * - ``stream4``
     - pass
     - the runner's seed in this design
   * - ``reset_bus4``
     - pass
     - the runner's seed and seeds 3 and 7, with ``+pclk_ratio=1.3``
   * - ``reset_core4``
     - pass
     - the runner's seed and seeds 3, 7 and 11 (the write at the release
       ended with PSLVERR in each)
   * - ``reset_release4_slow``, ``reset_release4_fast``, ``reset_values4``,
       ``reset_stream4``
     - pass
     - the runner's seed
   * - ``beam_enable4``
     - pass
     - 1, 7, 21 to 24 and the runner's seed 52044, seed 3 with each beam
       disabled in turn, and seed 5 with beam 2 disabled
   * - ``idle_after_reset4``, ``cal_idle_start``
     - pass
     - the runner's seed
   * - ``qmon4``
     - pass
     - the runner's seed, from a ``--no-coverage`` build. Beam 2 gave 3,840 bits, 57 bit
       errors and 13 error events, and the same frames of beams 0, 1 and 3 hold 0, 30 and
       12 bit errors
   * - ``xtc_regs4``
     - pass
     - the runner's seed (51,556), with ``+pclk_ratio=1.3``
   * - ``xtc_neighbour_dropout``, ``xtc_own_dropout``,
       ``xtc_neighbour_enable``, ``xtc_neighbour_mode``, ``xtc_reset_core``,
       ``xtc_reset_bus``, ``xtc_detect_latency_4x``, ``xtc_detect_latency_8x``
     - pass
     - the runner's seed, and seed 3 of every test but the two latency tests
       and seed 7 of ``xtc_own_dropout`` and ``xtc_reset_core``, with
       ``+pclk_ratio=1.3``. The latency was 82 strobes in every beam at 4x and
       8x. The read at the core reset release ended with PSLVERR in each run,
       and the defect of ``xtc_own_dropout`` rose 41 to 48 cycles after the
       first tap write
   * - ``audit_tap_restore``, ``audit_swap_write``, ``audit_cal_writes``
     - pass
     - the runner's seed and seeds 3 and 7. A tap write met the restore edge
       in dropout 3, 5 and 6 of ``audit_tap_restore``, and ``audit_cal_writes``
       saw 93 writes of ``XTC_CTRL`` refused before the end of the run in each
   * - ``audit_clear_edges``
     - pass
     - the runner's seed (59,516) and seeds 3 and 7, with ``+pclk_ratio=1.3``.
       They took 28, 32 and 47 trials until writes had landed in the first and
       the last cycle of a clear and in the cycle after one (1, 1 and 5 in a
       first cycle, 3, 4 and 3 in a last cycle), and each written tap was
       checked in the cycle after its write

Calibration tests
~~~~~~~~~~~~~~~~~

Four tests run the calibration sequencer through ``CAL_CTRL`` on the
four-beam build. They read ``CAL_STATUS``, ``CAL_RESULT[b]`` and the quality
monitor registers over APB, so their view of the steps is as fine as the
polling (one read takes about 10 to 20 core cycles). Register addresses of the
sequencer, the monitor and the preset table are taken from the interface
specification in the testbench.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - test
     - stimulus and checks
   * - ``cal_acquire``
     - Beams 0 and 1 read a channel at +2 % frequency offset and beams 2 and
       3 one at -2 % (``top4_cal_plus2.json``, ``top4_cal_minus2.json``,
       2,048-bit frames, random phase and first sync). Acquisition of all
       four beams is started with the first sample. ``CAL_STATUS.step`` must
       start at 1, never go back and reach 5, the run must end within 3,200
       bits with ``done`` set, ``fail`` clear and no failed beam, and every
       ``CAL_RESULT`` must read 0. Every beam must then show gain, offset,
       frequency and phase lock and sync locked in ``STATUS``. The first
       frame of each beam that matches its own source must start within 3,000
       bits of the first sample, and the figure is printed per beam.
   * - ``cal_ownership``
     - ``CTRL`` disables beam 3, the register loop enables are cleared, the
       monitor selector is 2, and every shadow coefficient, ``PEQ_SWAP`` code
       and preset word holds random data. A sweep without acquisition is
       started on all four beams with a measurement limit of 65,535 bits.
       While the first point of beam 0 is measured, writes to ``CTRL``,
       ``FE_CTRL``, ``TIM_CTRL``, ``LMS``, ``QM_CTRL``, the five sequencer
       settings, ``PEQ_SWAP`` and every ``PEQ_SHADOW[k]`` of every beam and
       every preset word must end with PSLVERR. A ``CAL_CTRL`` write without
       abort must end with OKAY and leave the run going. Every register must
       read back unchanged, beam 0 must hold preset 0 in its active bank, its
       cutoff code and the reset bank in its shadow, and the other beams their
       own banks. An abort must end the run with ``fail`` set. Afterwards beam
       3 must keep its initial codes, cutoff 8, no defect and no stream, the
       codes of beams 0 to 2 must stay frozen for 3,000 cycles, and every
       register must still read back unchanged. An abort while idle changes
       nothing, and ``CTRL`` and the preset table are writable again.
   * - ``cal_sweep``
     - Beam 0 reads a channel at +1 % offset with 512-bit frames
       (``top4_cal_sweep.json``), and beams 1 to 3 are silent. Acquisition and
       a sweep run on beams 0 and 1 over presets 0 and 1 and cutoff codes 7
       and 8, with two retries, a settling time of 128 bits and a window of
       128 crossings. The gain and offset step limits are raised to 1,024
       bits, so that beam 0 always reaches the sweep, and beam 0 must not
       fail in acquisition. The amplitude of beam 0 drops to 5 % for 600 cycles
       early in the second window. Every finished measurement is read from
       ``QM_STATUS`` and ``QM_JITTER``, and a reference of the sweep walks the
       points in order with their retries and picks the smallest valid
       jitter, keeping the lower point on a tie. The measurements must match
       the grid and retries exactly, at least one must be invalid,
       ``CAL_RESULT[0]`` must equal the reference choice and the cutoff code
       of beam 0 the chosen one. Beam 1 must fail in step 1 with no valid
       result, ``CAL_STATUS`` must show ``done``, ``fail`` and beam 1 failed,
       and the run must end within the watchdog of 60,000 cycles.
   * - ``cal_abort``
     - Beam 0 first swaps in a bank of its own (main tap 0xF8, next tap 8)
       with cutoff code 9, and presets 0 and 1 hold banks told apart by their
       main tap, with cutoff codes 7 and 8. Acquisition and a sweep run on beam
       0 with the settings of ``cal_sweep``. The testbench counts the sweep
       swaps from ``STATUS.active bank`` and, right after the second, reads
       the main tap of the active bank to know the preset in force and writes
       the abort. The run must end within 4,000 cycles with ``fail`` set and
       ``done`` clear. Beam 0 must then hold its own bank in ``PEQ_ACTIVE``,
       the preset in force at the abort in ``PEQ_SHADOW``, cutoff code 9 in
       ``CODES`` and at the port, and a bank flag that has toggled once per
       sweep swap and once for the restore. ``CTRL`` must read its register
       value. The expected values come from the abort rule of the calibration
       sequencer unit specification, typed into the testbench.
   * - ``cal_idle_start``
     - With every beam disabled in ``CTRL``, as after reset, the channels of
       ``cal_acquire`` are applied and acquisition is started on beams 0 and
       2. The run must end within 6,400 bits with ``done`` set and no fail,
       every ``CAL_RESULT`` must read 0, beams 0 and 2 must have strobed, and
       beams 1 and 3 must stay idle through the run (the cycle checks of
       ``idle_after_reset``). ``CTRL`` must still read 0, and 1,000 cycles
       after the run every beam must pass the idle checks of
       ``idle_after_reset``, so beams 0 and 2 have returned to flush. The
       bit-true replay covers the run. The flush at the end of the run can
       discard the first frame of the beam that locked last before any beat
       of it is sent, so a beam without beats is replayed as one that must
       send none
   * - ``cal_reset_bus``, ``cal_reset_core``
     - ``cal_acquire`` with one reset once ``CAL_STATUS.step`` has reached 2.
       After a bus reset of 2 to 6 bus clocks, a read of ``CAL_STATUS`` in the
       first bus cycle of the release must end with OKAY, busy or done and no
       fail, and the run must pass the checks of ``cal_acquire``. During a core
       reset of 20 cycles a read must end with PSLVERR and data 0, and a read
       in the first bus cycle of the release must return 0 with OKAY or
       PSLVERR. ``CAL_STATUS``, ``CAL_CTRL`` and every ``CAL_RESULT`` must then
       read 0 and ``CTRL`` 0. The read is configured again, acquisition is
       started again, and the checks of ``cal_acquire`` apply from the restart,
       with the first frame within 3,000 bits of it.

``cal_abort``, ``settings_held4``, ``cal_ownership``, ``cal_acquire`` and
``cal_sweep`` pass with the runner's seeds in ``make test``. ``cal_abort`` also
passed seeds 1 to 3, and ``cal_sweep`` seeds 2 and 3.
``cal_reset_bus`` and ``cal_reset_core`` pass with the runner's seeds and seeds 3 and 7 on the
fast build. The write or read at the core reset release ended with PSLVERR in each.
Over the 20 seeds of ``make acquire``, ``cal_acquire`` finds every first sync by bit
2,027, and every run passes its checks with no beam failed by the sequencer.

Acquisition at reset settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests of ``dv/top4/nrc_tb4_acquire.svh`` run every beam at the register
reset values, except for the sync mark, the frame length, for 8x
``CTRL.mode`` with a swap of the reset bank, and the bank and
``TIM_SETTLE`` that ``+sinc_cutoff`` and ``+tim_settle`` set. The AFE model delays its codes by
16 cycles (``+afe_latency=16``). Each beam is judged against the marks of its
own track. The first frame placed exactly on a mark must start within 3,000
bits of the bit from which the track can be read. Every complete frame with 48
or more unerased bits and no slip, unsynchronized or truncated flag must sit
exactly on a mark, and the unerased bits of the frames on their marks must
have an error rate below 1e-3, the accuracy point of the requirements. The
packet open when the channel ends is not judged. The testbench prints
``STATUS`` and ``POSTEQ_COEF`` of every beam at the end, and all four beams are
replayed bit-true. The plusarg ``+lms_en=0`` clears ``LMS.lms_en`` before the
enable, and ``+settle=1`` writes ``TIM_SETTLE`` 0x0000_2061 before it.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - test
     - stimulus and checks
   * - ``lms_weak_4x``, ``lms_weak_8x``
     - Four tracks at +2.0, -2.0, +1.1 and -1.4 % and 26 dB, with 1,024-bit
       frames (``top4_lms_weak_4x.json``, ``top4_lms_weak_8x.json``, 8,000
       bits). Each track is at 10 % of its amplitude until bit 300, 460, 600 or
       740, where it returns with a 16-bit edge, and the beams are enabled at
       bit 40 of track 0. The track can be read from its return.
   * - ``lms_noise_4x``
     - as ``lms_weak_4x``, with each track absent, so that ``adc_i`` carries
       the noise alone, until bit 340, 1,140, 2,040 or 2,990
       (``top4_lms_noise_4x.json``)
   * - ``lms_mode``
     - Every beam reads 5,000 bits without noise at -0.40 % and 4x
       (``top4_lms_mode_4x.json``) followed by 5,000 bits at 8x
       (``top4_lms_mode_8x.json``, another seed), enabled with the first
       sample. Halfway through the 4x part the bank that
       ``dv/model/preeq_bank.py`` designs for the 8x case is written to every
       shadow bank and ``CTRL.mode`` is set, and each swap is requested 40
       lines before the beam's channel changes rate. The first frame of the
       8x part must sit on a mark within 3,000 bits of the change, and the
       frame cut by the change may be truncated.
   * - ``acq_8x_plus2``, ``acq_8x_minus2``
     - 8x and 26 dB, every beam at +2.0 % or -2.0 % with its own data and
       random phase (``top4_acq_8x_*.json``, 6,000 bits, 2,048-bit frames),
       enabled with the first sample. The first mark of each track falls in
       the second half of its first frame, so the beam must be locked before
       it.
   * - ``acq_cal_8x``, ``acq_cal_phase_8x``, ``acq_cal_phase_8x_seed162``,
       ``acq_cal_phase_8x_seed185``, ``acq_cal_phase_8x_seed286``,
       ``acq_cal_phase_8x_uniform_seed46``, ``acq_cal_phase_8x_uniform_seed53``,
       ``acq_cal_phase_8x_uniform_seed63``, ``acq_cal_phase_8x_uniform_seed147``,
       ``acq_cal_settle_4x``, ``acq_cal_settle_8x``
     - Acquisition alone under the calibration sequencer on all four beams at
       8x or 4x and 26 dB, with 6,000 bits and 2,048-bit frames. The tracks
       are at +1.37, -1.62, +0.44 and -1.91 % (``top4_acq_cal_8x.json``, seed
       3), or every track is at ``+freq_offset`` with its own data and random
       phase. ``+sinc_cutoff`` swaps in a Hamming-windowed sinc in place of
       the reset bank, and ``+tim_settle`` writes ``TIM_SETTLE`` before the
       run (see the plusargs). ``CAL_STATUS`` must end with ``done``, no
       ``fail`` and no failed beam, and every ``CAL_RESULT`` must read 0. The
       poll of ``STATUS`` before the first one that shows phase lock must
       come by bit 820 of the count. ``acq_cal_phase_8x`` runs every track at
       +1.14 % from the reset bank, on seeds 2, 162, 185 and 286, and on
       seeds 46, 53, 63 and 147 with run lengths drawn uniformly from 3 to 9
       bits (``+runs=uniform``).
       ``acq_cal_settle_4x`` and
       ``acq_cal_settle_8x`` run every track at +0.89 % and +0.13 % from a sinc
       with a cutoff of 0.6 of the bit rate, with ``TIM_SETTLE`` 0x0000_4061.
   * - ``settle_4x``, ``settle_4x_aided``
     - 4x and 26 dB with 2,048-bit frames and ``TIM_SETTLE`` 0x0000_2061
       (blocks of 64 updates, threshold 32), 6,000 bits. ``settle_4x`` reads
       tracks at +2.0, -2.0, +1.1 and -1.4 % with aiding off
       (``top4_settle_4x.json``). ``settle_4x_aided`` reads a head at -1.9 %
       whose tracks differ by up to 0.1 % (``top4_settle_4x_aided.json``) with
       ``HF_CTRL`` at its reset fields and ``aid_en`` set.

Every test of this group passes except ``acq_cal_phase_8x_seed185``,
``acq_cal_phase_8x_seed286``, ``acq_cal_phase_8x_uniform_seed46`` and
``acq_cal_phase_8x_uniform_seed147``, in which the sequencer fails one beam at the phase step
(see the known issues). In ``acq_cal_phase_8x_seed162`` the frequency step ends at bit 344 of
the count and beam 3, the last, is first seen in phase lock at bit 675. The bit-true replay
agrees with the RTL in every ``acq_cal_phase_8x`` test.

Acquisition under crosstalk
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests ``xtalk_acq_*`` (``dv/top4/nrc_tb4_xtalk.svh``) read a head of four
adjacent tracks, written by one run of the channel model from
``top4_xtalk_acq_*.json``. Each beam reads its own track with its own data,
sync positions and phase, and each neighbouring track leaks into it at -16 dB
through a response 1.3 times wider than the read response and inverted. The
outer beams also see the tracks outside the band. Every track runs at the
head's offset of +2 % or -2 % plus a rate difference of its own of at most
0.1 %, and each case sets its own skews, whole and fractional, within 8 bits
either way. The channels are 4,600 bits long with 2,048-bit frames, and the
first mark of each track falls in the second half of its first frame.
``nrc_rdc4`` has no canceller instance yet, so these tests measure acquisition
on the uncancelled signal.

With every beam disabled, the testbench writes the sync mark, frames of 128
beats, the settings that *NCO, interpolator and timing loop* (section Lock
under crosstalk) gives for the crosstalk channel and, into every beam, the
pre-equalizer bank that ``dv/model/preeq_bank.py`` designs for the case,
swapped in with cutoff code 8 (for 8x after ``CTRL.mode``). It then enables
every beam and starts acquisition on all four through ``CAL_CTRL`` with the
default limits of the sequencer. Plusargs of the field names replace the
settings, and ``+case_file`` replaces the channel case.

.. list-table::
   :header-rows: 1
   :widths: 20 30 20

   * - register
     - field
     - value
   * - ``TIM_GAIN``
     - ``kp_trk_shift``, ``ki_trk_shift``
     - 6, 14
   * - ``TIM_LOCK``
     - ``ph_lock_thr``
     - 160
   * - ``TIM_TRACK``
     - ``ph_exit_thr``, ``ph_exit_shift``
     - 160, 7
   * -
     - ``fd_grid_thr``, ``reacq_level``
     - 144, 0
   * - ``SOVA``
     - ``guard_pre``
     - 16

``CAL_STATUS`` and the ``STATUS`` of every beam are polled until the first
source ends, and each poll is placed on the bit grid of the beam's own track
from the channel timing. One round of polls takes about 60 to 80 core cycles.
The checks are:

* ``CAL_STATUS.step`` starts at 1, never goes back and reaches 5, and the run
  ends within 3,200 bits with ``done`` set, ``fail`` clear and every
  ``CAL_RESULT`` at 0;
* every beam shows ``phase_lock`` (``TRACK``) by bit 3,000 and in every later
  poll;
* the first frame of every beam that matches its own source starts by bit
  3,000, at most one frame does not match it, at most 1 bit in 8 is wrong
  (a slip inside a frame leaves about half of the later bits wrong), the
  frames keep the sync grid, no full frame comes within 1 error in 8 of a
  frame of a neighbouring track, and no frame is truncated or overflows;
* the bit-true replay of all four beams agrees, and a beam that sent no beat
  is replayed as one that must send none.

Each run prints the first ``TRACK`` bit and the first frame bit of every beam.
With head frequency aiding and the settle test written by ``configure_xtalk_read``,
all eight cases fail on the runner's seed, with no beam in ``TRACK`` by bit 4,600 but
one (``xtalk_acq_4x_minus2_26db``, bit 928), and are listed in
``dv/known_failures.txt``. The figures and tables below were measured before aiding.
CI runs ``xtalk_acq_4x_plus2_15db`` and ``xtalk_acq_8x_minus2_26db``, and
``make acquire`` runs all eight cases (4x and 8x, +2 % and -2 %, 15 and 26 dB).

``xtalk_acq_8x_minus2_26db`` passes with the runner's seed. Its beams reach
frequency lock at bits 285 to 397, ``TRACK`` at 504 to 826 and their first
frames at 1,400 to 1,773. With seeds 2 and 4 it fails, because the
sequencer fails beams whose ``TRACK`` comes late and beams leave ``TRACK``
after entry. ``xtalk_acq_4x_plus2_15db`` fails. Its beams reach
``TRACK`` at bits 1,253 to 1,927, after the phase step has failed all four at
bit 904, beam 0 takes its first frame at bit 3,612, and beams 0, 2 and 3 slip
inside a frame. One seed of each case (``make acquire`` with
``ACQUIRE_SEEDS=1``) gave the figures below, and every run failed. The
bit-true replay agreed in every run.

.. list-table:: One seed of each crosstalk case
   :header-rows: 1
   :widths: 22 14 16 18 12 18

   * - case
     - frequency lock
     - ``TRACK``
     - first frame
     - failed beams
     - slips
   * - 4x, +2 %, 15 dB
     - 290 to 538
     - 1,639 to 2,218, one beam none
     - 1,701 to 3,378, one beam none
     - 0 to 3
     - 3 beams slip
   * - 4x, -2 %, 15 dB
     - 278 to 927
     - 608 to 4,290
     - 1,348 and 1,381, two beams none
     - 0 to 2
     - 1 beam slips
   * - 4x, +2 %, 26 dB
     - 427 to 799
     - 813 to 1,211
     - 1,214 to 1,969
     - 0
     - 3 beams slip
   * - 4x, -2 %, 26 dB
     - 278 to 504
     - 768 to 1,376
     - 1,349 to 1,861
     - 1 and 2
     - none
   * - 8x, +2 %, 15 dB
     - 304 to 745
     - 861 to 1,875
     - 1,210 to 1,858
     - 0 to 3
     - 3 beams slip
   * - 8x, -2 %, 15 dB
     - 529 to 1,483
     - 2,375 to 4,058
     - 3,181 to 3,633, one beam none
     - 0 to 3
     - 1 beam slips
   * - 8x, +2 %, 26 dB
     - 607 to 1,069
     - 1,006 to 1,713
     - 1,309 to 3,620
     - 0 to 3
     - 1 beam slips
   * - 8x, -2 %, 26 dB
     - 331 to 1,152
     - 596 to 1,715
     - 1,131 to 1,936
     - 0, 1 and 3
     - 1 beam slips

Most beams reach ``TRACK`` later than the phase step allows (bit 820 of the
count), so the sequencer fails them, although some still take the first mark
in time. At 15 dB the entry is slow without crosstalk as well. The case at
4x, +2 % and 15 dB with ``xtalk_db`` removed reached ``TRACK`` at bits 978 to
1,266 with the reset lock settings, and the phase step failed every beam.

On the design with the ``TRACK`` ceiling loaded on entry and the grid-confirmed
span end, before the canceller's reference line took in the post-equalizer
centre tap, ``make acquire`` ran the eight cases with 20 seeds each (160 runs,
80 beams per case). One run passed every check, and in 155 the sequencer reported
failed beams. Of the 640 beams, 391 reached ``TRACK`` and their first frame
within 3,000 bits. The bit-true replay agreed in every run.

.. list-table:: 20 seeds of each crosstalk case
   :header-rows: 1
   :widths: 22 14 16 24 24

   * - case
     - runs passed
     - beams within 3,000 bits
     - ``TRACK``
     - first frame
   * - 4x, +2 %, 15 dB
     - 0
     - 36
     - 607 to 4,438, 8 none
     - 1,074 to 4,076, 16 none
   * - 4x, +2 %, 26 dB
     - 0
     - 66
     - 455 to 4,439
     - 1,031 to 4,075, 1 none
   * - 4x, -2 %, 15 dB
     - 0
     - 23
     - 608 to 4,351, 10 none
     - 1,044 to 4,057, 32 none
   * - 4x, -2 %, 26 dB
     - 0
     - 66
     - 476 to 2,621
     - 1,036 to 3,948, 3 none
   * - 8x, +2 %, 15 dB
     - 0
     - 35
     - 627 to 3,736, 2 none
     - 1,043 to 4,091, 5 none
   * - 8x, +2 %, 26 dB
     - 0
     - 67
     - 434 to 3,405, 1 none
     - 1,030 to 3,906, 3 none
   * - 8x, -2 %, 15 dB
     - 0
     - 28
     - 628 to 4,508, 8 none
     - 1,042 to 4,090, 20 none
   * - 8x, -2 %, 26 dB
     - 1
     - 70
     - 450 to 2,336
     - 1,042 to 3,805, 1 none

Head frequency
~~~~~~~~~~~~~~

The tests ``hf_*`` (``dv/top4/nrc_tb4_head_freq.svh``) read a head of four
adjacent tracks written by one run of the channel model. Each neighbouring
track leaks into a beam at -16 dB with skews of up to 8 bits either way, and
every track runs at the head's offset plus a rate of its own of at most
0.1 %. Unless a row says otherwise the head is at 4x, 26 dB and +0.5 % with
512-bit frames, every beam's canceller subtracts and adapts at the skews of
``lock_loss_jump4``, and the testbench writes ``HF_CTRL`` with ``aid_en`` set
and the other fields at their reset values and ``TIM_SETTLE`` with
``settle_en`` set (n = 6, threshold 32). Plusargs of the field names replace
them.

``HF_STATUS`` and the ``STATUS`` of every beam are polled about every 60 core
cycles, and ``HF_FREQ`` and ``HF_SHARED`` every eighth poll. Each poll is placed
on the bit grid of each beam's own track from the channel timing, rate steps
included. Every poll checks that no reserved bit of ``HF_STATUS`` is set, that
no bit names a beam that is not built, that ``confirmed`` never comes without
``valid``, and that bits 31:20 of ``HF_FREQ`` and ``HF_SHARED`` read 0. Every
register read of these tests is logged with the cycle in which it was executed.
Every test ends with the bit-true replay of all four beams, which also compares
each logged read with the model's register in the cycle of the read
(``dv/model/reg_reads.py``, run by ``compare.py --reads``).

A frame is on the mark grid when it starts at a mark of the beam's own track,
at the mark after that of the frame before it, with neither slip,
unsynchronized nor truncated flag. A slip shows as a frame off the grid.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - stimulus and checks
   * - ``hf_cold_4x_15db``, ``hf_cold_4x_26db``, ``hf_cold_8x_15db``,
       ``hf_cold_8x_26db``
     - A cold start under the calibration sequencer at 4x or 8x and 15 or
       26 dB, from +2 % (4x at 15 dB, 8x at 26 dB) or -2 % (the other two), with
       random phase and first sync and 2,048-bit frames
       (``top4_hf_cold_*.json``, 4,600 bits). The skews differ per beam and
       case, whole and fractional, and reach 8 bits either way. The canceller
       skew fields are written for the case, and the sequencer sets
       ``subtract`` and ``adapt`` at the end of its run. The testbench writes
       the crosstalk settings of the ``xtalk_acq`` tests and ``TIM_SETTLE``,
       and leaves ``HF_CTRL`` at its reset value. ``HF_CTRL`` must read its
       reset value with ``aid_en`` set from the start of the run to the end.
       The run must end within 3,200 bits with ``done`` set, ``fail`` clear
       and every ``CAL_RESULT`` at 0. A poll must see the shared set, H must
       become valid and never be dropped, and when it becomes valid it must lie
       within the window of every track's frequency. While H is provisional,
       every fourth poll reads ``HF_FREQ`` and the ``FREQ`` of every beam out
       of ``PULL_IN`` and not in a defect, which must lie within the window of
       H (one NCO LSB is allowed for the truncation of both reads). Every beam
       must reach ``TRACK`` by bit 3,000 and stay there, its first frame that
       matches its own source must start by bit 3,000, every later frame must
       be on the mark grid, and no frame may be truncated or overflow.
   * - ``hf_dropout_one``, ``hf_dropout_all``
     - Dropouts to 10 % of 200, 2,000 and 5,000 bits on beam 1
       (``top4_hf_dropout_one.json``) and of 300, 5,000 and 1,200 bits on all
       four beams at once (``top4_hf_dropout_all.json``), 21,000 bits. Every
       beam must take its first frame by bit 3,000 and be in ``TRACK`` before
       the first dropout, and its frames must stay on the mark grid from the
       first on with no sync loss. For each dropout, bits 100 to 1,100 after
       its end must carry no error and no erasure and be covered by frames,
       the beam must not leave ``TRACK`` from the start of the dropout to the
       end of that span, ``defect_o`` must rise inside it, and the beam must
       be confirmed again within ``confirm_frames`` plus two frames of its
       end. H must stay valid and confirmed from its first confirmation to
       the end.
   * - ``hf_cold_dropout``
     - All four beams start cold and beam 2 drops to 10 % from bit 500 for
       1,500 bits (``top4_hf_cold_dropout.json``, 9,000 bits). No poll in
       beam 2's defect may show it in the shared set. Beams 0, 1 and 3 must
       reach ``TRACK`` and their first frame within 3,000 bits of the start,
       and beam 2 within 3,000 bits of the end of its dropout, every later
       frame on the mark grid and no beam out of ``TRACK`` after reaching it.
   * - ``hf_enable_load``
     - Beams 0 to 2 start cold. At bit 7,000, with H confirmed by all three,
       beam 3 is enabled, and it drops to 10 % from bit 7,300 for 2,000 bits
       (``top4_hf_enable_load.json``, 13,000 bits). Beam 3 must never be in
       the shared set and must be out of ``PULL_IN`` within 100 bits of the
       enable. In its dropout it must coast, and ``FREQ_AVG`` read while it
       coasts must lie within 2,100 NCO LSB (0.025 %) of its track's
       frequency, the coast that 2,000 bits allow with no slip. Its first
       frame must come before the dropout, its frames must stay on the mark
       grid across it, and bits 100 to 1,100 after its end must be free of
       errors. Beams 0 to 2 must stay on the mark grid and confirmed.
   * - ``hf_rate_step_1``, ``hf_rate_step_2``
     - At bit 18,000, with H confirmed by every beam, the bit rate of the
       whole head steps from +0.5 % to -0.5 % or to -1.5 %
       (``top4_hf_rate_step_1.json``, ``top4_hf_rate_step_2.json``, 26,000
       bits), with the lock loss settings of ``lock_loss_jump4`` and
       ``reacq_level`` 32 from bit 16,000. H must be dropped after the step.
       Each beam must realign on the mark grid within four frames of regaining
       phase lock, with no unerased error between the step and the end of its
       realigned frame, and the last beam must be realigned within the
       framer's loss limit of four frames plus its window of four bits plus
       3,000 bits of acquisition after the step. Every frame after the step
       that the meter places must sit exactly on a mark unless it carries the
       slip, unsynchronized or truncated flag. At the end H must be confirmed
       by every beam and lie within the window of the new rate.
   * - ``hf_rate_step_3``, ``hf_rate_step_4``
     - The checks of ``hf_rate_step_1`` on a head of four tracks at one rate
       without crosstalk, 26 dB and 1,024-bit frames (``+frame_beats=64``),
       with the canceller left at its reset value (``+canceller=0``). At bit
       9,000 the rate steps from -0.5 % to +0.5 % or from +0.5 % to -1.0 %
       (``top4_hf_rate_step_3.json`` on seed 3, ``top4_hf_rate_step_4.json``,
       18,000 bits), and ``reacq_level`` 32 is written at bit 6,000
       (``+reacq_bit=6000``).
   * - ``hf_rstep_*``
     - The checks of ``hf_rate_step_1`` on further steps of the whole head
       (``top4_hf_rstep_*.json``, 26,000 bits, 512-bit frames): +0.5 % to
       -1.0 % at 8x (``8x_down``), -1.0 % to +0.5 % without aiding at 8x and
       4x (``8x_up_noaid``, ``up_noaid``), +0.5 % to -1.0 % at bit 18,236,
       inside the sync mark of beam 1 and 6 bits before that of beam 0
       (``mark``), at bit 4,000 of a 12,000-bit read with ``reacq_level``
       written at bit 3,000 and H not required at the step (``early``), with
       each neighbour at -20 dB (``xt20``, to -1.5 %) and with the canceller
       off at -20 dB (``nocanc``). The small steps from +0.5 % to +0.8 %,
       +0.2 % and +0.7 % (``small_up``, ``small_down``, ``small_up2``) are
       judged by the window of H read at the step. When every new track rate
       lies within it, H must stay valid and every beam must keep its marks
       with no unerased error to the end of the read. Every unflagged frame
       after the step is also searched for a part-way slip, a window of 64
       unerased bits that fits the source one or two bits off its mark with a
       quarter of the errors at the mark or fewer. ``hf_rstep_checks`` runs
       these checks on streams built from the transmitted bits, without the
       design, and must find the slip in an unflagged frame and none in a
       clean stream or a flagged one.
   * - ``hf_lock_loss_jump``, ``hf_lock_loss_step_seed2``
     - ``lock_loss_jump4`` and ``lock_loss_step4`` (channel seed 2) with
       aiding and the settle test on, and the lock loss checks of those tests
       on beam 1. After the half-bit jump of track 1 alone, every poll of
       ``HF_STATUS`` from the event on must show H valid and confirmed, the
       other three beams confirmed and beam 1 neither in the shared set nor
       alone. The rate step of ``lock_loss_step4`` moves the whole head by
       1.5 %, beyond the window, so there H must be dropped at least once
       after the step and be confirmed by every beam at the end.
   * - ``hf_pull_in_events``
     - During the shared pull-in of a cold start (``top4_hf_pull_in.json``,
       9,000 bits) beam 1 is disabled at bit 150 and enabled again at bit 350,
       and at bit 200 ``CTRL.mode`` is written to 8x with a swap of beam 2 and
       back to 4x with a second swap at bit 350. Beam 1 must read ``STATUS``
       0 in bits 9:0 and be out of the shared set while disabled. Every beam
       must reach ``TRACK`` and its first frame within 3,000 bits of its own
       start (bit 350 for beams 1 and 2), with every later frame on the mark
       grid.
   * - ``hf_regs``
     - With H confirmed at bit 6,000 (``top4_hf_regs.json``, 17,000 bits),
       ``HF_FREQ`` must lie within the window of every confirmed beam's
       ``FREQ``. Forty writes of ``HF_CTRL`` with random data and strobes under
       traffic must end with OKAY and read back through a model of the
       writable bits, and ``HF_STATUS`` must read 0 whenever ``aid_en`` is
       clear. Writes of ``HF_STATUS``, ``HF_FREQ`` and ``HF_SHARED`` must end
       with PSLVERR. Clearing ``aid_en`` must leave ``HF_STATUS`` and
       ``HF_SHARED`` at 0, and setting it again must bring H confirmed within
       ``confirm_frames`` plus two frames.
   * - ``hf_reset_core``
     - A core reset alone of 20 cycles at bit 6,000 with H confirmed
       (``top4_hf_reset.json``). A read in the reset must end with PSLVERR and
       data 0. A write of ``HF_CTRL`` in the first bus cycle of the release
       must either end with OKAY and read back or end with PSLVERR and leave
       the reset value. ``HF_STATUS``, ``HF_FREQ`` and ``HF_SHARED`` must read 0
       and ``TIM_SETTLE`` its reset value. After the settings are written
       again every beam must reach ``TRACK`` within 3,000 bits, H must be
       confirmed again, and every beam must send at least four frames that
       match its source, with at most one that does not.
   * - ``hf_reset_bus``
     - A bus reset alone at bit 6,000 with H confirmed, under back-to-back
       writes of ``HF_CTRL.step_shift`` (10 to 13). A read of ``HF_STATUS`` in
       the first bus cycle after the release must end with OKAY and show H
       confirmed, and ``HF_CTRL`` must read either its old value or one of the
       written ones. H must stay confirmed in every poll, and every beam must
       pass the checks of a reading beam with no slip or unsynchronized frame.
   * - ``hf_phasor_4x_plus2``, ``hf_phasor_4x_minus2``,
       ``hf_phasor_8x_plus2``, ``hf_phasor_8x_minus2``, and the same four
       with ``_xtalk``
     - A cold start of four beams with the phasor pull-in at the reset value
       of ``HF_PULL``, at 4x or 8x and 26 dB, from +2 % or -2 % with track
       rates within 0.1 % of it and random phase, 512-bit frames
       (``top4_hf_phasor_*.json``, 7,000 bits). The four heads without the
       suffix have no crosstalk, and those with ``_xtalk`` leak each
       neighbouring track into a beam at -16 dB with skews of up to 8 bits,
       as the ``xtalk_acq`` heads do. The beams are enabled by firmware
       without the sequencer, with the crosstalk settings of the
       ``xtalk_acq`` tests, ``TIM_SETTLE`` as above and the canceller at its
       reset value. ``HF_PULL`` must read its reset value before and after
       the run. ``HF_STATUS.shot`` must never read 3, must read 0 while H is
       valid, and must have been polled at 2 before H first becomes valid
       (three shots at the reset value). Whenever a poll first shows H
       provisional, ``HF_FREQ`` must
       lie within the window (``HF_CTRL.window`` x 256 NCO LSB) of the
       frequency word of every track, taken from the channel model's bit
       period of that track. In every poll that shows a beam in ``TRACK`` and
       not in a defect, its ``FREQ`` must lie within the window of its own
       track (one NCO LSB is allowed for the truncation of the read). H must
       become provisional, and the first frame of every beam that matches its
       own source must start by bit 3,000, the requirement on the first sync,
       with every later frame on the mark grid and no frame truncated.
   * - ``hf_phasor_4x_plus2_block7``
     - The head and checks of ``hf_phasor_4x_plus2``, with ``HF_PULL.block2``
       written to 7 and ``win_shift`` to 8 (so that a window holds two blocks
       and gives a product) right after the beams are enabled and ``HF_PULL`` read
       back at that value before and after the run. At 2^7 strobes the block sum of
       ``nrc_timing_phasor`` takes its top bit from the sign of the
       accumulator shift, which no block of the reset value reaches.
   * - ``hf_pull_regs``
     - ``HF_PULL`` must read its reset value from the register map after power-up. Sixty writes with
       random data and strobes must end with OKAY and read back through a
       model of the writable bits (0x0F1F_3777), with ``HF_CTRL`` unchanged.
       Each field is written alone at all ones and at zero and read back, and
       the reset value must return after a reset.

With the shared pull-in of the run-length detector, every ``hf_*`` test but
``hf_rate_step_3``, ``hf_rate_step_4`` and ``hf_lock_loss_step_seed2`` failed
on the runner's seed, the timing loop assertion ``a_wait_below_entry`` stopped
several runs near bit 9,600, and the rows of the table below for the tests that
were not run again give what was seen then. With the phasor pull-in at the
reset value of ``HF_PULL``, ``hf_phasor_*``, ``hf_pull_regs``,
``hf_cold_4x_26db``, ``hf_cold_8x_26db``, ``settle_4x_aided`` and the
``aided_cal`` runs were run. All but ``hf_cold_4x_26db``, ``hf_cold_8x_26db``,
``hf_phasor_4x_plus2_xtalk``, ``hf_phasor_8x_minus2_xtalk``,
``aided_cal_4x_four_settle`` and ``aided_cal_8x_four_settle`` pass, and in
every one of them the bit-true replay and the register reads agree with the
RTL. Every failing test is listed in ``dv/known_failures.txt`` with what was
seen.

.. list-table:: Head frequency results, runner's seed
   :header-rows: 1
   :widths: 24 76

   * - test
     - seen
   * - ``hf_cold_4x_15db``, ``hf_cold_8x_15db``
     - with the run-length detector, no beam in ``TRACK`` and at its first sync by
       bit 3,000, with H provisional by bit 355 and outside the window at 8x and -2 %
   * - ``hf_cold_4x_26db``, ``hf_cold_8x_26db``
     - H provisional at bits 926 and 830 within the window of every track, every beam
       in ``TRACK`` by bit 1,903, but one beam at 4x and three at 8x send their first
       frame after bit 3,000 (3,092 to 3,517), and the sequencer fails all four beams
   * - ``hf_dropout_one``, ``hf_dropout_all``
     - first frames at bits 3,414 to 16,317, and the beams that are late recover from
       none of their dropouts
   * - ``hf_cold_dropout``
     - H dropped at bit 2,504, ``TRACK`` at bits 3,815 and 5,775 on beams 0 and 2 and
       never on beam 1, and beam 3 slips twice
   * - ``hf_enable_load``
     - only beams 1 and 2 confirmed at the enable, and beam 3 coasts on -54,968 NCO
       LSB against its track at -36,748
   * - ``hf_rate_step_1``
     - H provisional again after the drop at 0.47 % from the new rate, outside the
       window, and no beam realigned by bit 26,000
   * - ``hf_rate_step_2``
     - H dropped at bit 18,535 and provisional again at bit 18,799, no unerased
       error, beams 0 and 1 realigned 3,427 and 7,359 bits after the step against a
       bound of 5,052, and beams 2 and 3 not by bit 26,000
   * - ``hf_lock_loss_jump``
     - beam 1 does not realign on the mark grid after its relock, and another beam is
       unconfirmed in 275 of 788 polls
   * - ``hf_reset_bus``, ``hf_pull_in_events``
     - with the run-length detector, no beam confirmed by bit 6,000, so the checks
       under traffic and across the resets start from a head that is not confirmed
   * - ``hf_regs``
     - passes
   * - ``hf_phasor_*``
     - H provisional at bits 793 to 927 in the eight cases and within the window of every
       track (10,836 NCO LSB from a track at most, against 33,536), no poll of a beam in
       ``TRACK`` off its track's window (9,039 NCO LSB at most), the shot number polled at 2
       before H, and first frames at bits 990 to 1,513 without crosstalk and 1,347 to 2,494
       with it. Seven cases pass. In ``hf_phasor_8x_minus2_xtalk`` beam 0 slips twice after
       its first frame, so its frames leave the mark grid
   * - ``hf_pull_regs``
     - passes

Beams switched under traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``stress_beams4`` (``dv/top4/nrc_tb4_stress.svh``) draws every choice from
``+seed``. Every beam reads its own channel (``top4_stress.json``, 22,000 bits)
with ``tready`` high in a random 50 to 100 % of cycles, which alone never fills
a buffer. Up to 12 operations (``+operations``) are drawn with gaps of up to
2,500 cycles on beams 1 to 3, as long as 12,000 input lines of the channel
remain, and at least 6 must fit. Beam 0 is never touched. The operations are:

* a flush of one beam, disabled for up to 200 cycles;
* a disable or an enable of one beam;
* a swap of one beam with its bank and cutoff code unchanged;
* a W1C of every event and a clear of every counter of one beam;
* once per run, the stream of one beam held for 8,800 to 10,000 cycles, so
  that its buffer overflows while the other beams run (a second draw becomes
  a flush);
* a flush of beams 1 to 3 together, disabled for up to 400 cycles.

After each enable a frame start of that beam must be accepted within the
recovery bound of the stress tests of ``nrc_rdc1``. Every output must stay known,
and every access must end within 5 ``pclk_i`` plus 8 ``clk_i`` cycles. Beam 0
must pass the checks of ``stream4`` for a reading beam. On beams 1 to 3 no frame
may carry the slip or unsynchronized flag, at most one frame per held stream
may carry the overflow flag, at most one frame per disable or held stream may
be truncated, and every frame of 5 beats or more but the last must match its
own source. Two frames of a beam must follow each other without a gap in the
transmitted bits unless a switch, a swap or a held stream of that same beam fell
between their starts or the second carries the overflow flag, so a switch or an
overflow of another beam shows as a break. The bit-true replay of all four beams must agree.

``stress_beams4`` passes with the runner's seed (64,383) and seeds 5 and 6 on
the final test, and passed seeds 1 to 4 before one stream per run was held. At
the runner's seed 8 operations fit, among them a 9,278-cycle hold of beam 1
that overflowed its buffer once while beams 0, 2 and 3 went on undisturbed.
On a ``--no-coverage`` build beside other jobs it takes 85 to 180 s.

Collision rules of the canceller and the lock fields
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rules below are those of the interface specification and the unit
documents *Inter-track crosstalk canceller*, *NCO, interpolator and timing
loop*, *Beam datapath* and *Calibration sequencer* where two requests meet on
one register, tap or setting. Each has a stated outcome and at least one test
that fails when the outcome is broken. The tests named ``audit_*`` were added
for the rules that had none at the top level.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - rule
     - section
     - tests
   * - a tap write and an update of that tap at one edge: the write is taken
     - canceller, Collisions
     - ``xtc/collide``, ``xtc/model +writes=300``, ``top4/xtc_tap_write``
   * - a tap write and a restore at one edge: the write is taken
     - canceller, Collisions
     - ``top4/audit_tap_restore``
   * - a tap write while a neighbour's swap clears its taps: OKAY, the tap
       stays 0 and is not taken after the clear
     - canceller, Collisions, and the interface Collisions
     - ``xtc/clear_write``, ``top4/audit_swap_write``, ``top4/audit_clear_edges``
   * - a tap write during a flush or the beam's own settling hold: the write
       is taken
     - canceller, Tap update
     - ``top4/xtc_regs4`` (beams disabled), ``top4/audit_swap_write``
   * - a skew write under traffic: used from the next input strobe, taps kept
     - canceller, Registers
     - ``xtc/model +skew_random=1``, ``top4/audit_swap_write``
   * - ``subtract`` or ``adapt`` changed under traffic, or both set together
     - canceller, Collisions
     - ``xtc/model +ctrl_toggles=40``, ``top4/xtc_subtract_on``,
       ``top4/xtc_tap_write``
   * - a write of ``XTC_CTRL`` while the sequencer is busy: PSLVERR, nothing
       changes
     - canceller, Calibration sequencer
     - ``top4/xtc_regs4``, ``top4/xtc_calibrate``, ``top4/audit_cal_writes``
   * - the set of ``subtract`` and ``adapt`` at the end of a run and a write
       of ``XTC_CTRL`` just after it: the write is taken and kept
     - calibration sequencer, Ownership
     - ``calseq`` monitor of ``xtc_set_o``, ``top4/audit_cal_writes``
   * - writes of ``XTC_SKEW``, the taps, ``TIM_TRACK`` and ``TIM_LOCK`` while
       the sequencer is busy: OKAY, taken
     - calibration sequencer, Ownership
     - ``top4/xtc_regs4`` (skew), ``top4/audit_cal_writes``
   * - the flush that ends a run with the beam disabled keeps the taps
     - canceller, Flush and reset
     - ``top4/audit_cal_writes``
   * - a ``TIM_TRACK`` write between the two stages of a loop update, and a
       ceiling lowered below the counter in ``TRACK``
     - timing loop, Pipeline and Loop state
     - ``timing/random`` on three seeds in each mode
   * - ``reacq_level`` written under traffic
     - beam datapath, Reacquisition flag
     - ``top4/lock_loss_jump4``, ``top4/lock_loss_step4``,
       ``top/lock_loss_*``, with the bit-true replay
   * - an access in the first cycle after a core reset
     - interface, Reset epoch
     - ``top4/xtc_reset_core``, ``top4/reset_release4_*``,
       ``top4/reset_values4`` (``TIM_TRACK`` in the map)
   * - an access in the first cycle after a bus reset, and a write cut by it
     - interface, Bus reset
     - ``top4/xtc_reset_bus``, ``top4/reset_values4``

``audit_tap_restore`` reads four aligned tracks at 30 dB with each neighbour
at -22 dB (``top4_audit_restore.json``) with ``subtract`` set and ``adapt``
clear, so that a tap changes only on a write or a restore. The ten taps of
beam 1 are written back to back, each value different from the one before it
on that tap, while beam 1 falls to 10 % of its amplitude. The write that
reaches ``tap_write_i`` of the canceller in the cycle in which ``hold_i.defect``
rises lands on the restore edge. After every dropout that gave such a write,
and at the end, every tap must read its last written value. The test runs
dropouts until one write has landed on a restore edge, at most 40, and fails
if none has.

``audit_swap_write`` (``top4_audit_swap.json``, 12,000 bits) lets every
canceller learn for 4,000 bits and then clears ``adapt`` in beams 1 to 3.
Skew writes of beam 1 (one beyond the clamp) must read back and leave its taps
unchanged. Beam 2 then swaps to the bank it runs with a settling span of 1,023
cycles. While ``clear_upper`` of beam 1 is set, writes of beam 1's taps for
beam 2 and of beam 3's centre tap for beam 2 must end with OKAY and read 0,
a write of beam 1's centre tap for beam 0 and one of a tap of beam 2 itself
must be taken, and the clear bits must still be set after these checks. After
the clear and 1,000 more bits the taps for beam 2 must still read 0. With
``adapt`` set again they must leave zero within 3,000 bits.

``audit_cal_writes`` starts an acquisition on every beam with no signal. While
``busy`` is set, ``TIM_TRACK`` (all ones, then the crosstalk settings),
``TIM_LOCK``, ``XTC_SKEW`` and two taps of beam 1 must be written with OKAY
and read back, reserved bits 0, and a write of ``XTC_CTRL`` must end with
PSLVERR. Writes of another value to ``XTC_CTRL`` of beam 2 then follow each
other until one ends with OKAY. That value must be read in beam 2, the other
beams must read ``subtract`` and ``adapt`` set by the end of the run, and the
taps of beam 1 must keep the written values.

Every test closes with the bit-true replay of all four beams and the
comparison of every tap read with the model.

Canceller tap counts
--------------------

The canceller unit testbench ``tb_xtc`` (``dv/unit/xtc``) has a parameter ``TAPS``, which
it passes to ``nrc_xtc`` and which defaults to ``XTC_TAPS``. It is built three times: at 5
taps as suite ``xtc``, and with ``-GTAPS=3`` and ``-GTAPS=7`` as suites ``xtc_taps3`` and
``xtc_taps7``, whose file lists add the parameter to that of ``dv/unit/xtc``. A ``model``
test writes the tap count as the first line of its stimulus, and the bit-true model of the
canceller runs at that count, so its main delay is 9, 10 or 11 strobes. The testbench takes
its own main delay from ``TAPS`` as well. The model self-checks of ``make test`` run the
pass-through latency, the rounding of the centre tap, the alignment of every tap and
adaptation with subtraction off at 3, 5 and 7 taps, with the main delays of the unit
document, and they check that the model refuses any other tap count.

Both extra suites run the five ``model`` tests below. Every output of every cycle is
compared with the model, as in suite ``xtc``. Each test must also give at least 1,000
outputs and 500 errors, keep half of its outputs inside the rails while it subtracts, and
move the taps at least 1,000 times while it adapts with no neighbour or enable changes. The
last test is also run at 5 taps in suite ``xtc``.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - plusargs of ``model``
     - stimulus
     - further check
   * - ``+skew0=-8 +skew1=8 +writes=300 +gaps=1``
     - skews at both limits, ``mu_shift`` 8 and ``leak_shift`` 8, 300 tap writes at random
       times under adaptation, strobes with random gaps
     - a quarter of the writes at an edge at which an update lands
   * - ``+skew0=8 +skew1=-8 +ctrl_toggles=40 +mu=6 +leak=0``
     - the opposite limits, ``subtract`` and ``adapt`` set to random values 40 times, no
       leakage
     - 20 changes of the enables
   * - ``+subtract=0 +adapt=1 +gaps=1``
     - adaptation enabled with subtraction off
     - no tap moves
   * - ``+holds=1 +toggles=1 +flushes=5 +writes=100 +skew_random=1 +gaps=1``
     - defect and settling holds, neighbours leaving, rejoining, changing mode, losing lock
       and swapping, flushes, tap writes, and skews drawn from -16 to 15 and changed under
       traffic
     - 3 defect holds, 2 leaves and 2 swaps of each neighbour, 2 flushes, 50 writes and a
       skew change
   * - ``+full_range=1 +mu=0 +leak=0 +writes=300 +gaps=1``
     - taps written over the whole 16-bit range, ``mu_shift`` 0 and no leakage
     - 100 outputs at each rail and 100 inside them, and a tap at the limit of its
       accumulator

A write is counted as meeting an update when the shared error was valid two cycles before
it, both enables are set and no hold or flush falls in those cycles, because the update of
that error lands at the edge that takes the write.

.. list-table:: Results
   :header-rows: 1
   :widths: 20 15 65

   * - suite
     - build
     - result
   * - ``xtc_taps3``
     - 35 s
     - 5 of 5 pass in 10.8 s. In the first test 205 of 283 writes met an update, and in the
       last 31,366 tap values sat at an accumulator limit.
   * - ``xtc_taps7``
     - 42 s
     - 5 of 5 pass in 20.7 s. In the first test 231 of 314 writes met an update, and in the
       last 55,794 tap values sat at an accumulator limit.
   * - ``xtc``
     - 38 s
     - 36 of 36 pass, the full-range test in 2.5 s with 42,444 tap values at a limit

The builds are coverage builds with two compile jobs, run as ``python3 dv/run_tests.py
--suite <suite> --jobs 2``. The two extra suites therefore add two builds of about 40 s and
about 34 s of tests to ``make test``. Outside CI, the 35 other lines of
``dv/unit/xtc/tests.txt`` were run once on each extra build with the runner's seeds, and the
five tests of each extra suite on seeds 101 to 105, in builds without coverage. All 120 runs
passed.

Head frequency unit
-------------------

The unit testbench ``tb_head_freq`` (``dv/unit/head_freq``) drives ``nrc_head_freq`` with four
beams through a port-level model of each timing loop. The model obeys the orders of
``aid_o`` as the timing loop document states them (a load leaves ``PULL_IN``, a member
follows S, a return waits for the end of a hold), clamps an aided integrator to the window
and reports a mark or a loss at the end of every 512-strobe frame in ``TRACK``. Its strobes
come every other cycle and now and then one cycle early or late. While ``aid_o.pull`` is set
and no start is seen, a beam in ``PULL_IN`` counts its strobes outside holds and offers a
window product sum five cycles after every 2^w of them, and a cycle without ``pull`` or with
``start`` cancels what is on its way. The angle of a product sum is the drift of the beam's
track against S over one block of 2^b strobes, with a small spread. Some sums have any
angle at full size, some are zero and some are small. Each track's rate lies within ±0.1 %
of a common rate within ±2 %. Holds, disables, writes of ``aid_en``, ``window``,
``step_shift`` and ``HF_PULL`` and changes of the common rate come at random on the fixed
seed of each test, and ``aid_en`` starts clear as ``HF_CTRL`` does. The unit's own
assertions run throughout.

A reference of the shots follows the rules of the document *Head frequency*, section Phasor
pull-in, one cycle at a time from the inputs and the status of that cycle. It counts the
results of a cycle while the unit gathers and no start came in the two cycles before, ends a
shot on the cycle that brings the count to ``shot_results`` (0 as 1) with every result of
that cycle, takes the angle of the shot sum by the stepped algorithm of the document, and
moves S 35 cycles later by theta x 2^(19-b) with b of that shot, limited to ±2^30.
The shot sum is normalized first, shifted down into 24 bits or, when small, up to at least
2^22.
A cycle with no member, the move cycle and a drop (seen as H falling) issue a start. The
testbench checks at the ports:

- the shared set, against the members formed from the inputs and status of the cycle before,
- S in ``status_o`` after every cycle, and in ``aid_o.shared`` of every beam one cycle later,
  against the reference (moves, zeroing by ``aid_en``, a drop, an empty set without a held
  beam in ``PULL_IN``, kept by an empty set of holds),
- every angle against a floating-point ``atan2`` of the shot sum, within 1.34 steps of
  2^-16 turn (the final rounding, the rounded table and the last step) plus 40 LSB of the
  normalized vector, for the truncated shifts,
- ``HF_STATUS.shot``, and ``aid_o.start``, ``block`` and ``window`` two cycles after each
  start, the same for every beam, and ``aid_o.pull``,
- H valid after the move of the last shot with the moved S when it is provisional, and
  never provisional at any other time,
- an aided beam sees H valid, and a provisional H reads the value of S,
- after a drop with ``aid_en`` set, every active beam that was not confirmed or lost its
  confirmation in the cycle of the drop is ordered back, and a confirmed beam that keeps its
  confirmation away from its edge is not.

A test fails unless it has seen a drop, a provisional H, a confirmed H, a step of a
confirmed H, a confirmed beam lost at a drop, a move checked against floating point and a
result offered during an angle, and ``holds`` also a set emptied by holds. ``shots`` must
also see a move out of the pull-in range, a shot that ends past ``shot_results``, shots
restarted by an empty set and by ``aid_en`` cleared, a zero shot sum, an angle dropped by an
empty set and a result two cycles after a start.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - test
     - stimulus
   * - ``random``
     - a hold every 4,000 cycles per beam on average, a loss at one frame end in 12, 400,000
       cycles; ``HF_PULL`` at its reset value on odd seeds and drawn at random on even ones
   * - ``holds``
     - a hold every 600 cycles per beam and a loss at one frame end in 30, with shots of 4
       results of 64-strobe windows, so that S has moved when the holds empty the set
   * - ``drops``
     - a loss at one frame end in 4 and ``aid_en`` written 0 about every 40,000 cycles
   * - ``shots``
     - ``HF_PULL`` drawn at random and written again about every 3,000 cycles (block fields
       below 2 and ``win_shift`` above 12 included), a loss at one frame end in 3, ``aid_en``
       written 0 about every 4,000 cycles, a scratch that holds every beam about every
       6,000 cycles, one sum in 4 of any angle and one in 3 zero, 800,000 cycles
   * - ``aligned``
     - every beam on one strobe pattern with no slip and no disable, the frame ends of all
       beams in one cycle and a loss at one frame end in 5, so that two beams are confirmed
       in one cycle and one beam loses its confirmation while another gains one

To show that the checks can fail, four changes were made one at a time to a copy of the
reference and run on the design before the normalization of small sums: the move one cycle
later, results counted two cycles after a start, one result
more per shot, and the final rounding of the angle dropped. Each gave errors on ``shots``
(seed 12), and all but the second also on ``random`` (seed 1). The second gave none on
either test while the strobes came strictly every other cycle, because every result then
arrived an even number of cycles after a start, so the strobes now slip by a cycle now and
then.

All twelve runs pass. The widest angle error seen is 0.93 steps of 2^-16 turn. A copy of the
reference without the upward normalization of small shot sums gave errors on ``shots``
(seed 12). The start in the first cycle after reset is not checked on its own, because
``aid_en`` starts clear and the beams offer nothing in that cycle, so n is 0 there anyway.
