Novelda-RDC interface specification
===================================

Novelda-RDC is a PRML read channel for optical media. Each beam takes two 8-bit
ADC samples per core clock, drives the gain, offset and anti-alias cutoff DACs
of its analog front end, and writes one AXI4-Stream of framed channel bits with
6-bit LLRs and erasure flags. Two builds are delivered. ``nrc_rdc1`` has one
beam and ``nrc_rdc4`` has four. Both are thin tops over
``nrc_rdc_core #(.NUM_BEAMS(n))``, so they behave the same apart from the number
of beams. Settings of the format, the loops and the detector are global and
shared by every beam, and each beam has its own window of status, counters and
coefficients. Registers are reached through one 32-bit APB4 slave, and one
interrupt output serves the whole build.

The core clock ``clk_i`` is the ADC word clock (600 MHz). The APB slave runs on
``pclk_i``, which can have any frequency and phase relative to ``clk_i``.

Ports
-----

``nrc_rdc1``
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 12 46

   * - port
     - dir
     - width
     - domain
     - function
   * - ``clk_i``
     - in
     - 1
     -
     - core clock, ADC word clock
   * - ``rst_ni``
     - in
     - 1
     - async
     - core reset, active low
   * - ``pclk_i``
     - in
     - 1
     -
     - APB clock
   * - ``presetn_i``
     - in
     - 1
     - async
     - APB reset, active low
   * - ``adc_i``
     - in
     - [1:0][7:0]
     - core
     - ADC sample pair, lane 0 earlier in time
   * - ``gain_code_o``
     - out
     - 8
     - core
     - VGA gain code
   * - ``offset_code_o``
     - out
     - 8
     - core
     - offset DAC code, two's complement
   * - ``cutoff_code_o``
     - out
     - 4
     - core
     - anti-alias low-pass cutoff code
   * - ``defect_o``
     - out
     - 1
     - core
     - defect flag (dropout or off-track) and loop hold
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - core
     - stream beat valid
   * - ``m_axis_tready_i``
     - in
     - 1
     - core
     - stream beat accepted
   * - ``m_axis_tdata_o``
     - out
     - 128
     - core
     - bits, LLRs and erasure flags
   * - ``m_axis_tuser_o``
     - out
     - 5
     - core
     - frame sideband
   * - ``m_axis_tlast_o``
     - out
     - 1
     - core
     - last beat of a frame
   * - ``psel_i``
     - in
     - 1
     - bus
     - APB select
   * - ``penable_i``
     - in
     - 1
     - bus
     - APB enable
   * - ``pwrite_i``
     - in
     - 1
     - bus
     - APB write
   * - ``paddr_i``
     - in
     - 16
     - bus
     - APB byte address
   * - ``pwdata_i``
     - in
     - 32
     - bus
     - APB write data
   * - ``pstrb_i``
     - in
     - 4
     - bus
     - APB write strobes
   * - ``pprot_i``
     - in
     - 3
     - bus
     - APB protection, ignored
   * - ``prdata_o``
     - out
     - 32
     - bus
     - APB read data
   * - ``pready_o``
     - out
     - 1
     - bus
     - APB ready
   * - ``pslverr_o``
     - out
     - 1
     - bus
     - APB error response
   * - ``irq_o``
     - out
     - 1
     - bus
     - interrupt, active-high level

``nrc_rdc4``
~~~~~~~~~~~~

``nrc_rdc4`` has the ports of ``nrc_rdc1``. Every beam port (``adc_i``, the
four DAC outputs and the five stream ports) becomes an array over the beams
with the beam index as its outermost dimension, for example
``adc_i [3:0][1:0][7:0]`` and ``m_axis_tdata_o [3:0][127:0]``. Element *b*
belongs to beam *b* and its register window. Clocks, resets, APB and ``irq_o``
are single and shared.

ADC samples
-----------

``adc_i`` is sampled on every rising edge of ``clk_i`` by the beam's input
register. Each lane is an 8-bit two's complement sample in which 0 is
mid-scale. Lane 0 is the earlier sample in time, so the sample stream of a beam
is ``adc_i[0]``, ``adc_i[1]`` of one cycle followed by ``adc_i[0]``,
``adc_i[1]`` of the next. At 4x oversampling one channel bit spans 4 samples
(2 clocks, 300 Mb/s). At 8x it spans 8 samples (4 clocks, 150 Mb/s). There is
no valid signal, and every pair is used.

DAC codes
---------

The DAC code outputs come straight from registers in the core domain and change
only on rising edges of ``clk_i``.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - output
     - reset
     - convention
   * - ``gain_code_o``
     - 128
     - unsigned. The VGA gain is (code - 128) x 26 / 256 dB relative to
       nominal, so the steps are linear in dB and a larger code gives more gain.
   * - ``offset_code_o``
     - 0
     - two's complement. The offset DAC adds code x 0.5 ADC LSB to the signal
       ahead of the ADC.
   * - ``cutoff_code_o``
     - 8
     - unsigned index of the anti-alias low-pass. A larger code gives a higher
       cutoff. It changes only when a pre-equalizer swap carries a new code.
       The figures of this specification assume a one-pole low-pass with its
       corner at 75 MHz x 2^(code/4), which is 300 MHz at code 8.
   * - ``defect_o``
     - 0
     - 1 while the beam's front end flags a dropout or off-track defect and
       holds its loops.

The loop arithmetic behind the codes, and the detection delay of
``defect_o``, are given in the document *Front-end control*. With the
dropout source enabled, as after reset, a beam whose input-referred level is
below the no-signal set level (``FE_QUIET.quiet_set``) flags a dropout
(``defect_o`` and ``STATUS.dropout``) and holds its loops for as long as the
silence lasts. A beam that has had no signal since reset or since it was
enabled therefore keeps its reset or initial codes.

Output stream
-------------

Each beam has one AXI4-Stream master without ``tkeep``, ``tstrb``, ``tid`` or
``tdest``. A beat carries 16 consecutive channel bits.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - bits
     - content
   * - ``tdata[15:0]``
     - channel bits, NRZ, bit 0 first in time
   * - ``tdata[16+6i+5:16+6i]``
     - LLR of bit *i*, 6-bit two's complement with the bit as sign (bit 1
       gives a negative LLR, bit 0 a positive one). The magnitude is the
       reliability multiplied by ``SOVA.llr_scale``, saturated to 31.
   * - ``tdata[112+i]``
     - erasure flag of bit *i*. An erased bit has LLR 0. Bits are erased
       over defect spans, fade spans and spans in which the loops reacquire
       lock, each
       widened by the guards ``SOVA.guard_pre`` and ``guard_post`` (see
       *Viterbi detector and soft-output unit*, section LLR and erasure).
   * - ``tuser[0]``
     - frame start, set on the first beat of every frame
   * - ``tuser[1]``
     - slip, the frame was realigned by an early or late sync
   * - ``tuser[2]``
     - unsynchronized, the frame was placed by the flywheel after sync loss
   * - ``tuser[3]``
     - truncated, the frame was cut short by an output buffer overflow, by a
       realignment after sync loss or by a clear of the framer (beam disabled,
       framer disabled or mode change)
   * - ``tuser[4]``
     - overflow, beats before this frame were dropped
   * - ``tlast``
     - last beat of a frame, including a truncated one

The stream follows the AXI4-Stream stability rules. Once ``tvalid`` is
asserted, it stays asserted and ``tdata``, ``tuser`` and ``tlast`` stay
unchanged until the cycle in which ``tready`` is high. ``tvalid`` never waits
for ``tready``. ``tvalid`` is low during a core reset and in the first cycle
after it.

The channel never waits, so the beam writes into a two-frame output buffer
(256 beats). A beat that finds the buffer full is dropped and counted in
``CNT_LOST_BEATS``. The last beat already in the buffer is then marked with
``tlast`` and ``tuser[3]``, the rest of that frame is discarded, and the first
frame written afterwards carries ``tuser[4]`` on its first beat. The overflow
event is raised at the first dropped beat.

Frame format
~~~~~~~~~~~~

A frame is the sync period, ``FRAME_LEN.frame_beats`` beats of 16 bits (32 to
128 beats, 512 to 2,048 bits). Every frame starts a new beat with
``tuser[0]`` and ends with ``tlast``, so a frame is one packet of exactly
``frame_beats`` beats unless the output buffer truncates it. The sync mark
found in the bit stream is the first ``FRAME_CTRL.sync_len`` bits of a frame
and is delivered like any other bits. Frames found off-centre in the search
window keep their length (missing bits are erased, surplus bits are dropped and
counted in ``CNT_DROPPED_BITS``) and carry ``tuser[1]``. The sync search, the
flywheel, sync loss and realignment are specified in the document *Sync and
framing*. A beam searches for a mark only while its timing loop has phase lock
or is disabled, so the first frame after reset, a beam enable or a mode change
starts at a mark that reaches the framer after phase lock.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1
   :widths: 15 15 15 55

   * - domain
     - clock
     - reset
     - contents
   * - core
     - ``clk_i``
     - ``rst_ni``
     - every beam, the register bank, the core side of the APB bridge, stream
       and DAC outputs
   * - bus
     - ``pclk_i``
     - ``presetn_i``
     - APB4 slave, interrupt synchronizer

Each reset is asserted asynchronously and released synchronously to its own
clock through a two-stage reset synchronizer. The bus logic leaves reset on the
second rising edge of ``pclk_i`` after ``presetn_i`` rises. The synchronized
core reset then passes two register stages on its way to the units, so the
core logic leaves reset on the fourth rising edge of ``clk_i`` after ``rst_ni``
rises, and every unit of both builds leaves reset on that same edge. Either
reset can be applied alone, at any time and for any length, including less
than one period of the other clock. Either clock can also stop, ``clk_i`` at
any time and ``pclk_i`` while no access is in progress. A stopped clock acts as
a slow one, because the rules of this document are counted in clock edges.

Core reset
~~~~~~~~~~

A core reset returns every register, loop, coefficient bank, counter and
buffer of every beam to its reset value. While it lasts, ``tvalid`` is low, the
DAC outputs carry their reset values and ``defect_o`` is low. Beats in the
output buffer are lost. The bus side stays up. It ends with PSLVERR every
access whose request was up during the reset and every access that starts once
it sees the reset, without waiting for the reset to end. An access that starts
before the bus side sees a short reset can be executed normally after it (see
Reset epoch). ``irq_o``
falls within one core clock plus three bus clocks because every event register
is cleared. ``CTRL.beam_en`` is cleared as well, so every beam is idle after a
core reset until firmware enables it (see Beam enables and start-up).

Bus reset
~~~~~~~~~

A bus reset alone leaves the core domain running and every register unchanged.
This includes ``CTRL``, which lives in the core domain. Beams that were enabled
keep running and streaming, so a write of an RW-I register after the bus reset
is still refused, and beams that were disabled stay idle. While the bus reset
lasts, ``pready_o``, ``pslverr_o``, ``prdata_o`` and ``irq_o`` are low. An
access in progress on the bus is abandoned. If it is a write that the core has
already sampled, the core either completes it or not, and no other write can
result. The written register then holds either its old value or the
value of that write with its own strobes. A read in progress has no effect
(reads of ``EVENT`` or a counter have no side effect). After the bus reset, the
bus side raises no request until the core has confirmed across the
synchronizers that it is idle. An access that arrives in the meantime waits
with ``pready_o`` low.

APB transfers
-------------

The slave follows APB4. ``pready_o`` is low in the access phase until the core
has executed the access, and is high for exactly one cycle at its end. Read
data and ``pslverr_o`` are valid in that cycle and are zero otherwise.
``paddr_i[1:0]`` and ``pprot_i`` are ignored. A write updates only the bytes
whose ``pstrb_i`` bit is set, and a bit of an action field (``EVENT``,
``PEQ_SWAP.swap``, ``CNT_CLEAR``) in a byte without its strobe counts as 0.
Whether an access ends with PSLVERR does not depend on ``pstrb_i``.

Every access crosses into the core domain once. An access takes at most 5
``pclk_i`` cycles plus 9 ``clk_i`` cycles from the start of its access phase to
``pready_o``, at any clock ratio and also when it follows another access at
once. The bound does not apply to an access during which either reset is
asserted, to an access whose access phase starts while the reset-epoch flag can
still be visible to the bus side (see Reset epoch), or to the first access
after a bus reset, which also waits for the idle confirmation.

.. list-table:: Access outcomes
   :header-rows: 1
   :widths: 50 50

   * - case
     - outcome
   * - read of a mapped register
     - OKAY, register value
   * - write of a RW register or field
     - OKAY, bytes with their strobe set are written
   * - read of an unmapped address (including a beam window whose beam is
       not built)
     - PSLVERR, read data 0
   * - write of an unmapped address or of a RO register
     - PSLVERR, nothing changes
   * - write of ``PEQ_SHADOW[k]`` or ``PEQ_SWAP`` while ``STATUS.swap_pending``
       of that beam is set
     - PSLVERR, nothing changes
   * - write of an RW-I register while a built beam is enabled in
       ``CTRL.beam_en`` or ``CAL_STATUS.busy`` is set
     - PSLVERR, nothing changes (see Settings held while beams run)
   * - write of a register that holds a field owned by the running
       calibration sequencer
     - PSLVERR, nothing changes (see Calibration sequencer)
   * - an access that starts while the bus side sees the reset-epoch flag set
     - PSLVERR at once, read data 0, nothing changes
   * - an access whose request the core sees while its reset-epoch flag is set
     - PSLVERR, read data 0, nothing changes (see Reset epoch)

Reset epoch
~~~~~~~~~~~

The core side leaves reset with a reset-epoch flag set. It clears the flag
once it has seen the bus request low, and it never executes a request while
the flag is set. Instead, it answers such a request at once with a reject,
which the bus side returns as PSLVERR with read data 0. While the core is in
reset it cannot answer, so the bus side also watches a core-in-reset level
through a synchronizer. It ends a pending access on that level only once the
request has been up for three bus clocks, because only then was the level
sampled after the request rose, and a request that was up during a core reset
is never executed after it.

The following rules result, for a core reset of any length, including one
shorter than a bus clock:

* An access is never executed twice.
* An access that starts while the bus side sees the flag set (through a
  two-stage synchronizer) ends with PSLVERR at once. Its request is not sent.
* A request that was up during a core reset, or that the core first sees
  before it has seen the request low after that reset, is rejected with
  PSLVERR and not executed. A write that the core executed before such a reset
  is cleared by the reset, like every other register.
* A request raised after the core has cleared the flag is executed normally,
  even if the bus side sees the flag from that reset later.
* The acknowledge of an access that the core executed just before a reset can
  already be inside the bus-side synchronizer. The access then ends with OKAY
  and its read data, and the reset clears the write afterwards.
* While the core is held in reset, a pending access ends with PSLVERR at most
  7 ``pclk_i`` cycles after the later of the reset assertion and the start of
  its access phase.

The flag is visible to the bus side for at most 8 ``clk_i`` cycles plus 3
``pclk_i`` cycles after the later of two events, the release of ``rst_ni``
and the end of an access that was pending during the reset. An access whose
access phase starts later than that is executed normally.

Interrupt
~~~~~~~~~

``irq_o`` is high while any beam has an event bit set whose enable bit in
``EVENT_EN`` is set. It is a level synchronized into the bus domain through a
two-stage synchronizer, so it follows the event registers by one core clock
plus up to three bus clocks. It falls when the event bits are cleared or
disabled, or at a core reset.

Register map
------------

Addresses are byte addresses of 32-bit registers. The global window starts at
0x0000. Beam *b* has its window at 0x1000 x (*b* + 1), so the windows of
``nrc_rdc4`` are at 0x1000, 0x2000, 0x3000 and 0x4000. A window of a beam that
is not built, and every address not listed here, is unmapped. Reserved bits
read 0 and ignore writes.

Access types are RW (read and write), RW-I (read and write while the beams
are idle, see Settings held while beams run), RO (read only, a write ends with
PSLVERR), W1C (write 1 to clear), and WO-A (an action bit that reads 0).

Global window
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 17 10 63

   * - offset
     - name
     - access
     - reset value in ``nrc_rdc1`` / ``nrc_rdc4``
   * - 0x000
     - ID
     - RO
     - 0x4E52_4443
   * - 0x004
     - BUILD
     - RO
     - see fields
   * - 0x008
     - CTRL
     - RW
     - 0x0000_0000
   * - 0x00C
     - IRQ_STATUS
     - RO
     - 0x0000_0000
   * - 0x020
     - FE_CTRL
     - RW
     - 0x1860_8223
   * - 0x024
     - FE_GAIN
     - RW
     - 0x0000_7262
   * - 0x028
     - FE_DROPOUT
     - RW
     - 0x0000_1C2B
   * - 0x02C
     - FE_OFFTRACK
     - RW
     - 0x2030_04A0
   * - 0x030
     - FE_DEFECT
     - RW
     - 0x0020_082F
   * - 0x034
     - FE_QUIET
     - RW-I
     - 0x0000_5040
   * - 0x040
     - TIM_CTRL
     - RW
     - 0x0004_0003
   * - 0x044
     - TIM_GAIN
     - RW
     - 0x0C09_0502
   * - 0x048
     - TIM_LOCK
     - RW
     - 0x0D80_8006
   * - 0x04C
     - TIM_TRACK
     - RW
     - 0x0080_0580
   * - 0x050
     - PEQ_CFG
     - RW
     - 0x0080_0018
   * - 0x054
     - TIM_SETTLE
     - RW
     - 0x0000_2060
   * - 0x060
     - TARGET
     - RW-I
     - 0x0002_0043
   * - 0x064
     - LMS
     - RW
     - 0x0014_0401
   * - 0x068
     - SOVA
     - RW-I
     - 0x1C08_10A2
   * - 0x06C
     - HF_PULL
     - RW
     - unmapped / 0x0701_3653
   * - 0x070
     - HF_CTRL
     - RW
     - unmapped / 0x1083_02C0
   * - 0x074
     - HF_STATUS
     - RO
     - unmapped / 0x0000_0000
   * - 0x078
     - HF_FREQ
     - RO
     - unmapped / 0x0000_0000
   * - 0x07C
     - HF_SHARED
     - RO
     - unmapped / 0x0000_0000
   * - 0x080 + 4k
     - POSTEQ_INIT[k], k = 0 to 10
     - RW
     - 0x0000_4000 for k = 5, else 0
   * - 0x0C0
     - SYNC_PATTERN
     - RW-I
     - 0xFF1C_7C3C
   * - 0x0C4
     - SYNC_MASK
     - RW-I
     - 0xFFFF_FFFF
   * - 0x0C8
     - FRAME_CTRL
     - RW-I
     - 0x0443_2001
   * - 0x0CC
     - FRAME_LEN
     - RW-I
     - 0x0000_0040
   * - 0x100 to 0x13F
     - calibration sequencer
     - see below
     - see below
   * - 0x140 to 0x17F
     - quality monitor
     - see below
     - see below
   * - 0x800 to 0xFFF
     - preset table
     - see below
     - see below

With these values a beam reads a PR(3,4,4,3) channel with minimum run 3 at 4x
once ``SYNC_PATTERN`` holds the format's sync mark and the beam is enabled in
``CTRL.beam_en``. Unit specifications can refine the loop defaults, and
``nrc_reg_pkg`` and the C register header carry the values in force.

Global fields
~~~~~~~~~~~~~

Every field resets to the value given by its register's reset value above.

.. list-table::
   :header-rows: 1
   :widths: 16 12 22 50

   * - register
     - bits
     - field
     - meaning
   * - ID
     - [31:0]
     - id
     - constant 0x4E52_4443
   * - BUILD
     - [3:0]
     - beams
     - number of beams, 1 or 4
   * -
     - [15:8]
     - detect_latency
     - detection latency L in strobes, 64 in ``nrc_rdc1`` and 82 in
       ``nrc_rdc4`` (see Latencies)
   * -
     - [23:16]
     - framer_delay
     - framer delay in bits (see Latencies)
   * - CTRL
     - [0]
     - mode
     - requested mode, 0 = 4x, 1 = 8x. It takes effect in each beam at that
       beam's next pre-equalizer swap.
   * -
     - [15:8]
     - beam_en
     - bit *b* enables beam *b*. Every bit resets to 0, and a disabled beam
       is held in flush (see Beam enables and start-up). Bits of beams that
       are not built read 0.
   * - IRQ_STATUS
     - [7:0]
     - beam_irq
     - bit *b* is set while ``EVENT & EVENT_EN`` of beam *b* is not zero
   * - FE_CTRL
     - [0], [1]
     - gain_en, offset_en
     - gain and offset loop enables
   * -
     - [6:4]
     - loop_decim
     - loop update decimation
   * -
     - [11:8], [15:12]
     - attack_shift, decay_shift
     - peak and bottom tracker time constants
   * -
     - [23:16]
     - agc_target
     - envelope target
   * -
     - [31:24]
     - lock_window
     - gain and offset lock window
   * - FE_GAIN
     - [3:0], [7:4]
     - gain_acq_shift, gain_trk_shift
     - gain loop gains, acquisition and tracking
   * -
     - [11:8], [15:12]
     - offset_acq_shift, offset_trk_shift
     - offset loop gains, acquisition and tracking
   * - FE_DROPOUT
     - [7:0], [11:8], [14:12]
     - dropout_thr, dropout_hyst, dropout_win_shift
     - dropout depth below the smoothed level, hysteresis and short filter
   * - FE_OFFTRACK
     - [7:0], [11:8]
     - offtrack_thr, offtrack_hyst
     - off-track threshold and hysteresis
   * -
     - [23:16], [31:24]
     - centre_win, drift_win
     - centre window and code drift window
   * - FE_DEFECT
     - [3:0]
     - defect_mask
     - enabled defect sources
   * -
     - [7:4], [11:8]
     - snap_shift, slow_avg_shift
     - snapshot interval and slow average time constant
   * -
     - [23:16]
     - drift_hold_limit
     - drift detector hold limit
   * - FE_QUIET
     - [7:0], [15:8]
     - quiet_set, quiet_clear
     - no-signal set and clear levels, in units of two level steps
   * - TIM_CTRL
     - [0], [1]
     - timing_en, fd_en
     - timing loop and frequency detector enables
   * -
     - [15:8]
     - exp_phase
     - expected crossing phase in 1/256 bit (0 for a 4-tap target)
   * -
     - [23:16]
     - pd_amp_thr
     - smallest amplitude next to a crossing that the phase detector uses
   * - TIM_GAIN
     - [4:0], [12:8]
     - kp_acq_shift, kp_trk_shift
     - proportional gain shifts
   * -
     - [20:16], [28:24]
     - ki_acq_shift, ki_trk_shift
     - integral gain shifts
   * - TIM_LOCK
     - [3:0]
     - fd_win_shift
     - frequency detector window 2^m bits
   * -
     - [15:8], [23:16]
     - fd_lock_thr, ph_lock_thr
     - frequency lock threshold, phase error threshold of the lock counter in ``ACQUIRE``
   * -
     - [27:24]
     - favg_shift
     - longest span of the coast frequency estimate, 2^m strobes
   * - TIM_TRACK
     - [7:0]
     - ph_exit_thr
     - phase error threshold of the lock counter in ``TRACK``
   * -
     - [11:8]
     - ph_exit_shift
     - ceiling of the lock counter in ``TRACK`` and its value on entry,
       2^m - 1 (5 to 10)
   * -
     - [23:16]
     - fd_grid_thr
     - off-grid threshold of the frequency detector's clean-window test
   * -
     - [12]
     - reacq_confirm
     - 1 ends a reacquisition span only at a sync mark found in its window
       with no slip, 0 also at a realignment or a slip
   * -
     - [29:24]
     - reacq_level
     - error level that opens a reacquisition span, by the short error
       average or by counts of large and moderate errors, and any level but 0
       also lets the phase error open one, 0 turns every test off
   * - TIM_SETTLE
     - [0]
     - settle_en
     - 1 lets a beam enter ``TRACK`` only when its integrator has settled
   * -
     - [7:4], [15:8]
     - settle_shift, settle_thr
     - settle block of 2^n phase updates (n below 2 acts as 2), and the
       largest change of the integrator over a block in units of 256 NCO LSB
   * - HF_CTRL
     - [0]
     - aid_en
     - head frequency aiding of ``nrc_rdc4``; 0 drops H
   * -
     - [7:4], [11:8]
     - step_shift, confirm_frames
     - step 2^-k of H toward a confirmed beam, and marks in a row that
       confirm a beam (0 acts as 1)
   * -
     - [23:16], [31:24]
     - window, aided_limit
     - half-width of the window around H in units of 256 NCO LSB, and frames
       that a beam may stay aided unconfirmed (0 for no limit)
   * - HF_PULL
     - [2:0], [6:4], [10:8]
     - block0, block1, block2
     - block shift b of shots 0, 1 and 2 of the shared pull-in, blocks of
       2^b strobes (values below 2 act as 2)
   * -
     - [13:12], [20:16]
     - shots, shot_results
     - shots before H becomes provisional, and window results of each member
       summed in one shot (0 acts as 1 in both)
   * -
     - [27:24]
     - win_shift
     - member windows of 2^w strobes (values above 12 act as 12)
   * - HF_STATUS
     - [0], [1]
     - valid, confirmed
     - H is valid, and confirmed rather than provisional
   * -
     - [5:4]
     - shot
     - the current shot of the shared pull-in, 0 while the set is empty
   * -
     - [15:8], [23:16], [31:24]
     - confirmed_set, shared_set, alone_set
     - one bit per beam: confirmed, in the shared pull-in set, running alone
   * - HF_FREQ
     - [19:0]
     - freq
     - H in NCO LSB, the top 20 bits of the integrator word in two's
       complement. Bits 31:20 read 0, as in ``FREQ`` of a beam window
   * - HF_SHARED
     - [19:0]
     - shared_freq
     - the shared pull-in integrator S in the same format
   * - PEQ_CFG
     - [5:0]
     - afe_latency
     - cycles from a new cutoff code to the first pair equalized with the new
       bank
   * -
     - [25:16]
     - settle_span
     - timing and LMS hold after a swap, in cycles
   * - TARGET
     - [3:0], [7:4], [11:8]
     - tap_a, tap_b, tap_c
     - target taps (a, b, b, a) or (a, b, c, b, a)
   * -
     - [16]
     - five_tap
     - 1 selects the 5-tap target
   * -
     - [17]
     - min_run3
     - 1 prunes the trellis for minimum run 3, 0 for minimum run 2
   * - LMS
     - [0]
     - lms_en
     - post-equalizer adaptation enable
   * -
     - [12:8], [20:16]
     - mu_shift, leak_shift
     - LMS step size and leakage shifts
   * - SOVA
     - [3:0]
     - llr_scale
     - reliability to LLR scale
   * -
     - [13:8], [21:16]
     - guard_pre, guard_post
     - erasure guard bits before and after a defect, fade or reacquisition span
   * -
     - [7:4]
     - fade_rise
     - rise of the gain code above its baseline, in codes, that a fade span
       needs (reset 10)
   * -
     - [29:24]
     - fade_level
     - short average of the LMS error magnitude, in quarters of an LSB of the
       equalized sample, against which fade spans are judged (reset 28). 0 turns
       fade spans off
   * - POSTEQ_INIT[k]
     - [15:0]
     - coef_init
     - post-equalizer tap *k* after reset and flush, two's complement
   * - SYNC_PATTERN
     - [31:0]
     - sync_pattern
     - sync mark. The mark must not occur in the data within ``err_tol`` bit
       errors, because the framer takes such a copy for a mark. The reset
       value 0xFF1C_7C3C occurs within the reset ``err_tol`` of 3 in data with
       max-entropic runs of 3 to 9 bits. The figures of this specification
       assume the mark 0xF000_FFF0, whose runs of 12 bits do not occur in
       such data.
   * - SYNC_MASK
     - [31:0]
     - sync_mask
     - bits of the mark that are compared
   * - FRAME_CTRL
     - [0]
     - enable
     - framer enable
   * -
     - [13:8]
     - sync_len
     - sync mark length in bits
   * -
     - [19:16]
     - err_tol
     - bit errors allowed in a sync mark (see ``SYNC_PATTERN``)
   * -
     - [22:20]
     - window
     - search window, plus or minus bits
   * -
     - [27:24]
     - loss_limit
     - counted misses before sync loss
   * - FRAME_LEN
     - [7:0]
     - frame_beats
     - frame length in beats, 32 to 128

The scaling and use of each loop, detector and framer field is defined in the
specification of the unit that reads it.

Beam enables and start-up
~~~~~~~~~~~~~~~~~~~~~~~~~

``CTRL.beam_en`` resets to 0, so after a core reset every beam is disabled and
stays idle until firmware sets its bit. A disabled beam is held in flush from
the core cycle after the write that clears its bit, or from the reset. It
ignores ``adc_i``, makes no strobes and detects no bits. Its ports and
registers show the following.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - port or register
     - idle beam
   * - ``m_axis_tvalid_o``
     - low after a core reset. When a running beam is disabled, the beats
       already in its output buffer and the beat that closes the open frame
       are still delivered, and ``tvalid`` then stays low.
   * - ``gain_code_o``, ``offset_code_o``
     - the codes of ``FE_INIT`` (128 and 0 after reset)
   * - ``cutoff_code_o``
     - its current code (8 after reset), which changes only with a swap
   * - ``defect_o``
     - low
   * - ``STATUS``
     - bits [8:0] read 0 (no lock, sync state search, no defect). ``coasting``
       (bit 9) is set during the settling hold of a swap, which an idle beam
       also takes, and is 0 otherwise.
   * - ``XTC_STATUS`` (``nrc_rdc4``)
     - ``present_lower`` and ``present_upper`` read 0. ``clear_lower`` and
       ``clear_upper`` follow the swaps of the neighbours as in a running beam.
   * - ``CODES``
     - the three codes at the ports (0x0008_0080 after reset)
   * - ``EVENT``, the counters, ``OUTBUF_LEVEL``
     - unchanged by the idle beam (0 after reset)

Registers stay accessible while a beam is idle, and swaps requested with
``PEQ_SWAP`` take effect as in a running beam. Firmware starts the channel
after a core reset as follows.

#. It waits until the reset epoch is over, or repeats an access that ended
   with PSLVERR (see Reset epoch).
#. It writes the RW-I settings (``TARGET``, ``SOVA``, ``SYNC_PATTERN``,
   ``SYNC_MASK``, ``FRAME_CTRL``, ``FRAME_LEN``), which are accepted because
   no beam is enabled, and any other settings, ``FE_INIT`` and ``EVENT_EN``
   of each beam.
#. It loads the pre-equalizer shadow bank of each beam and swaps it in with
   ``PEQ_SWAP``, which also sends the cutoff code, and waits until
   ``STATUS.swap_pending`` is clear. For 8x, ``CTRL.mode`` is written before
   the swap, because the mode takes effect with it.
#. It writes ``CTRL`` with the mode and the ``beam_en`` bits of the beams to
   run. Each enabled beam leaves flush in the next core cycle and acquires
   from its flush state.

A beam acquires in the order gain, offset, frequency and phase, and its LMS
adapts only after that. The post-equalizer coefficients keep the values of
``POSTEQ_INIT`` from the flush, and in ``nrc_rdc4`` the canceller taps of the
beam keep theirs, until every enabled loop reads locked in ``STATUS``
(``gain_lock``, ``offset_lock`` and ``phase_lock``, where a loop disabled in
``FE_CTRL`` or ``TIM_CTRL`` counts as locked). An update is applied in a cycle
only if, in the cycle before, those loops were locked and neither a
reacquisition span nor a faded span was open (see Faded spans and the
document *Beam datapath*). A beam enabled on a weak track or on noise
therefore keeps its initial equalizer until the track is read with every loop
locked.

Instead of the last step, firmware can start the calibration sequencer, which
enables the masked beams for the length of its run. A masked beam whose
``beam_en`` bit is clear returns to flush when the run ends, so firmware sets
the bits of the beams to keep running before it starts the sequencer (see the
calibration sequencer unit specification, End of a run).

An enabled beam locks and finds its first sync mark within 3,000 channel bits,
from a frequency offset of up to ±2 % and any phase. The bits count from the
enable, or from the first bit of the signal for a beam that is enabled on
silence or on noise.

Settings held while beams run
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The detector, the soft-output unit and the framer read ``TARGET``, ``SOVA``,
``SYNC_PATTERN``, ``SYNC_MASK``, ``FRAME_CTRL`` and ``FRAME_LEN`` at every
strobe or bit, and a change would corrupt the bits, LLRs and frames already in
flight. The front end compares its short level with the levels in ``FE_QUIET``
in every cycle, and a change in mid-read could start or end a hold, or restart
the detector of a beam that has had no signal, at a point that the medium did
not cause. These registers have access type RW-I. A write of one of them that the
core executes in cycle *t* (see Register write timing) ends with PSLVERR and
changes nothing when, in cycle *t*, ``CTRL.beam_en`` has the bit of a built
beam set or ``CAL_STATUS.busy`` is set. Otherwise it is written like an RW
register. Reads are always accepted.

The settings are shared by all beams, so in ``nrc_rdc4`` every beam must be
disabled. The outcome depends neither on ``pstrb_i`` nor on the value written,
so a write of the value already held is refused as well. ``CTRL.beam_en`` is
taken as it is in cycle *t*, including a ``CTRL`` write executed before. After
a core reset every beam is disabled, so the settings are written before the
first ``CTRL`` write that enables a beam. To change them later, firmware
writes ``CTRL`` to clear ``beam_en``, then the settings, then ``CTRL`` to set
``beam_en`` again. The beams are held in flush while disabled, so they restart
from their flush state with the new settings.
The framer enable sits in ``FRAME_CTRL`` and follows the same rule.

Beam window
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 20 10 14 42

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - STATUS
     - RO
     - live
     - [0] gain_lock, [1] offset_lock, [2] freq_lock, [3] phase_lock,
       [5:4] sync_state (0 search, 1 locked, 2 flywheel, 3 lost), [6] defect,
       [7] dropout, [8] offtrack, [9] coasting, [12] active mode,
       [13] active bank, [14] swap_pending
   * - 0x004
     - EVENT
     - W1C
     - 0x00
     - [0] overflow, [1] sync_lost, [2] realign, [3] slip, [4] defect_start,
       [5] drift_disable
   * - 0x008
     - EVENT_EN
     - RW
     - 0x00
     - [5:0], one enable per EVENT bit
   * - 0x00C
     - CODES
     - RO
     - live
     - [7:0] gain code, [15:8] offset code, [19:16] cutoff code
   * - 0x010
     - FE_INIT
     - RW
     - 0x0080
     - [7:0] gain_init, [15:8] offset_init (codes loaded at reset and flush)
   * - 0x014
     - PEQ_SWAP
     - RW, WO-A
     - 0x0800
     - [0] swap (WO-A), [11:8] cutoff code sent with every swap (RW)
   * - 0x018
     - FREQ
     - RO
     - live
     - [19:0] timing loop frequency register
   * - 0x01C
     - FREQ_AVG
     - RO
     - live
     - [19:0] coast frequency estimate
   * - 0x020
     - CNT_SYNC_FOUND
     - RO
     - 0
     - syncs found
   * - 0x024
     - CNT_SYNC_MISSED
     - RO
     - 0
     - syncs missed and replaced by the flywheel
   * - 0x028
     - CNT_SLIPS
     - RO
     - 0
     - slips
   * - 0x02C
     - CNT_DROPPED_BITS
     - RO
     - 0
     - bits dropped after late syncs
   * - 0x030
     - CNT_LOST_BEATS
     - RO
     - 0
     - beats dropped by the output buffer
   * - 0x034
     - CNT_DEFECTS
     - RO
     - 0
     - defects started
   * - 0x03C
     - CNT_CLEAR
     - WO-A
     - 0
     - [5:0] bit *i* clears the counter at 0x020 + 4\ *i*
   * - 0x040
     - OUTBUF_LEVEL
     - RO
     - 0
     - [8:0] beats held by the output buffer, in its memory, in flight to its output
       register and in that register (0 to 258)
   * - 0x100 + 4k
     - PEQ_SHADOW[k], k = 0 to 32
     - RW
     - 0x100 for k = 0, else 0
     - [9:0] shadow bank coefficient *k*, two's complement, 8 fractional bits
   * - 0x200 + 4k
     - PEQ_ACTIVE[k], k = 0 to 32
     - RO
     - 0x100 for k = 0, else 0
     - [9:0] active bank coefficient *k*
   * - 0x300 + 4k
     - POSTEQ_COEF[k], k = 0 to 10
     - RO
     - live
     - [15:0] post-equalizer coefficient *k*, two's complement
   * - 0x400
     - XTC_CTRL
     - RW
     - 0x0014_0400
     - [0] subtract, [1] adapt, [12:8] mu_shift, [20:16] leak_shift
   * - 0x404
     - XTC_SKEW
     - RW
     - 0x0000
     - [4:0] skew_lower, [12:8] skew_upper, two's complement in bits
   * - 0x408
     - XTC_STATUS
     - RO
     - live
     - [0] present_lower, [1] present_upper, [4] clear_lower, [5] clear_upper
   * - 0x500 + 0x20j + 4m
     - XTC_TAP[j][m], j = 0 to 1, m = 0 to ``XTC_TAPS`` - 1
     - RW
     - 0
     - [15:0] canceller tap *m* of neighbour *j*, two's complement, 14
       fractional bits

Status and coefficient fields are read from the units as they are in the cycle
the core executes the read. Coefficients and canceller taps read back
zero-extended to 32 bits.
The pre-equalizer banks live in the pre-equalizer, and a write of
``PEQ_SHADOW[k]`` is stored there. A write of ``PEQ_SWAP`` with bit 0 set
requests a swap that carries the cutoff code in bits [11:8] of the same
write, or the stored code when byte 1 is not strobed. The swap itself (the
delay for a cutoff change, the mode change and the settling hold) is specified
in the document *Pre-equalizer*, section Swap timing. ``PEQ_ACTIVE`` changes only at a
swap.

The registers from 0x400 belong to the inter-track crosstalk canceller and
exist only in ``nrc_rdc4``, which is built with ``XTC_TAPS`` = 5. In
``nrc_rdc1`` these offsets are unmapped, so a read ends with PSLVERR and read
data 0, and a write ends with PSLVERR and changes nothing. Neighbour *j* = 0
(lower) is beam *b* - 1 and *j* = 1 (upper) is beam *b* + 1. Beam 0 has no
lower neighbour and beam 3 no upper one. The taps of a missing neighbour are
unmapped, and its skew field and status bits are reserved. ``XTC_CTRL`` holds
the subtraction and adaptation enables and the step and leakage shifts of the
canceller, in the format of ``LMS``. A skew field is used clamped to -8 to +8.
A skew of 0 lines the neighbour up with the bit that the beam detects from the
same post-equalized sample, and a positive skew means that the neighbour reads
a place on its track that many bits after beam *b* picks up its crosstalk.
``present_lower`` and
``present_upper`` are set when the reference of the beam's last strobe came
from an active neighbour, and ``clear_lower`` and ``clear_upper`` while a swap
of that neighbour holds its taps at zero. The use of every field is defined in
the document *Inter-track crosstalk canceller*.

Register write timing
~~~~~~~~~~~~~~~~~~~~~

The core executes an access in one core cycle *t*, the cycle in which the
register bank (``u_core.u_regbank`` in both builds) has ``access_i`` high.
``write_i``, ``addr_i``, ``wdata_i`` and ``strb_i`` of that cycle give the
access, with the data before the strobes are applied, and ``done_o`` in cycle
*t* + 2 comes with ``error_o`` set when the access was refused. This port is
the observation point for executed writes. A write that is not refused
behaves as follows.

* A register changes at the end of cycle *t*, so a read executed in cycle
  *t* + 1 or later returns the new value, and the settings outputs
  (``fe_cfg_t``, ``peq_cfg_t`` and the other settings structs, the mode and
  the beam enables) carry it from cycle *t* + 1.
* A write of ``PEQ_SHADOW[k]`` gives ``peq_coef_write_t`` with ``write`` high
  in cycle *t* + 1 only, with index *k* and the coefficient after the strobes.
* A write of ``PEQ_SWAP`` with bit 0 set gives ``peq_swap_t`` with
  ``request`` high in cycle *t* + 1 only, with the cutoff code of the write.
* A write of ``XTC_TAP[j][m]`` gives ``xtc_tap_write_t`` with ``write`` high
  in cycle *t* + 1 only, with *j*, *m* and the tap of cycle *t* with its
  strobed bytes replaced. The tap takes the value at the end of cycle
  *t* + 1.
* ``EVENT`` and ``CNT_CLEAR`` act at the end of cycle *t*.

A read returns the register and status values of cycle *t*. Accesses are at
least 8 core cycles apart.

Events and counters
~~~~~~~~~~~~~~~~~~~

An event bit is set at the end of every core cycle in which its source pulse
is high. The sources are one-cycle pulses: a beat finding the output buffer
full (overflow), the framer entering sync loss (sync_lost), a match while sync
is lost (realign), a match off-centre in the window (slip), the front end
starting a defect (defect_start) and the front end disabling its drift check
(drift_disable). Writing 1 clears an event bit, and a 0 leaves it unchanged.

Each counter is 32 bits wide and saturates at 0xFFFF_FFFF. It adds 1 in every
core cycle in which its source pulse is high (``CNT_DROPPED_BITS`` adds the
number of bits the framer reports in that cycle). A read returns all 32 bits
from one core cycle, so the value is never torn.

Collisions
~~~~~~~~~~

APB accesses are executed one at a time, so two bus accesses never meet.
Requests from the bus, the units and the calibration sequencer can meet as
follows.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - case
     - outcome
   * - W1C of an event bit in a cycle in which its source pulses
     - the bit stays set (the new event wins)
   * - ``CNT_CLEAR`` of a counter in a cycle in which it counts
     - the counter holds the amount of that cycle (1, or the dropped bits)
   * - read of a counter in a cycle in which it counts
     - the value before that cycle's increment
   * - shadow write or swap request while a swap is pending
     - PSLVERR, nothing changes
   * - ``CTRL.mode`` written while a swap is pending
     - the pending swap applies the mode value present one cycle before it
       takes effect
   * - swap request with a new ``CTRL.mode`` written earlier
     - the swap applies the new mode, and the beam flushes its datapath
   * - ``CTRL.mode`` written with no swap following
     - no effect until the next swap
   * - write of a loop setting (``FE_*``, ``TIM_*``, ``PEQ_CFG``, ``LMS``,
       ``POSTEQ_INIT[k]``, ``XTC_CTRL``, ``XTC_SKEW``) while its unit is in the
       middle of an update
     - the new value reaches the unit one core cycle after the write, and the
       unit specification states when it is taken
   * - write of an RW-I register while a built beam is enabled or the
       calibration sequencer is busy
     - PSLVERR, nothing changes (see Settings held while beams run)
   * - firmware and calibration sequencer swap in the same cycle
     - cannot happen. While the sequencer runs it owns the swap and a firmware
       swap ends with PSLVERR.
   * - write of a field owned by the running calibration sequencer
     - PSLVERR, nothing changes (see Calibration sequencer)
   * - write of ``CTRL.beam_en`` that disables a beam
     - the beam flushes from the next core cycle and its registers stay
       accessible
   * - write of ``XTC_TAP[j][m]`` taking effect at the edge at which the
       canceller updates or restores that tap
     - the written value is taken and the update or restore of that tap is
       lost
   * - write of ``XTC_TAP[j][m]`` while a swap of neighbour *j* holds its taps
       at zero
     - OKAY, the tap stays 0

Calibration sequencer (0x100 to 0x13F)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The calibration sequencer is controlled and observed through these registers.
Offsets in the range that are not listed are unmapped.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 62

   * - offset
     - name
     - access
     - fields
   * - 0x100
     - CAL_CTRL
     - RW, WO-A
     - [0] start (WO-A), [1] abort (WO-A, always accepted), [2] acquire,
       [3] sweep, [15:8] beam mask
   * - 0x104
     - CAL_STATUS
     - RO
     - [0] busy, [1] done, [2] fail, [6:4] step (0 idle, 1 gain, 2 offset,
       3 frequency, 4 phase, 5 LMS, 6 sweep), [15:8] failed beams
   * - 0x108
     - CAL_TMO_GAIN
     - RW
     - [15:0] gain step timeout, [31:16] offset step timeout, in bits
   * - 0x10C
     - CAL_TMO_TIMING
     - RW
     - [15:0] frequency step timeout, [31:16] phase step timeout, in bits
   * - 0x110
     - CAL_TMO_LMS
     - RW
     - [15:0] LMS step timeout, [31:16] monitor measurement timeout, in bits
   * - 0x114
     - CAL_SETTLE
     - RW
     - [15:0] settling time after a sweep swap, in bits
   * - 0x118
     - CAL_SWEEP
     - RW
     - [7:0] preset mask, [23:8] cutoff code mask, [27:24] retries
   * - 0x120 + 4b
     - CAL_RESULT[b], b = 0 to 7
     - RO
     - [2:0] chosen preset, [3] valid, [6:4] failed step (0 none, 1 to 5
       acquisition step, 6 sweep), [11:8] chosen cutoff code, [31:16] jitter
       at the chosen point

While ``CAL_STATUS.busy`` is set, the sequencer owns these fields, and a write
to a register that contains one of them ends with PSLVERR and changes nothing:
``CTRL.mode``, ``CTRL.beam_en``, ``FE_CTRL.gain_en`` and ``offset_en``,
``TIM_CTRL.timing_en`` and ``fd_en``, ``LMS.lms_en``, ``PEQ_SWAP``,
``PEQ_SHADOW[k]``, the preset table, ``QM_CTRL.select`` and, in ``nrc_rdc4``,
``XTC_CTRL.subtract`` and ``adapt``, which it holds at 0 in every beam. At the
end of a run that was not aborted it sets both in every beam. In ``nrc_rdc4``
writes of ``HF_CTRL`` and ``HF_PULL`` are refused while it is busy, so aiding
keeps the values firmware wrote before the run. Writes of
``CAL_TMO_GAIN``, ``CAL_TMO_TIMING``, ``CAL_TMO_LMS``, ``CAL_SETTLE`` and
``CAL_SWEEP`` are refused in the same way, because the sequencer reads them
live. A write of ``CAL_CTRL`` while busy ends with OKAY and changes nothing
but through its abort bit. ``CAL_CTRL.abort`` is always accepted, and it
returns every owned field to its register value. When a sweep swap has already
reached the beam under sweep, the abort also restores that beam's active
pre-equalizer bank contents and cutoff code from before its sweep, and
``busy`` stays set until the restoring swap has taken effect. Beams whose
sweep had ended keep their result and the point applied to them. The five
acquisition timeouts add up over the steps, so a step can use the time that
the steps before it left unused. The steps, waits, sweep order, reset values
and the exact effect of an abort are given in the calibration sequencer unit
specification.

Quality monitor (0x140 to 0x17F)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The quality monitor is controlled and read through these registers. Offsets in
the range that are not listed are unmapped. The histogram counts the samples
at the detector input of the selected beam. In ``nrc_rdc4`` these are the
canceller outputs, so the levels show what is left after cancellation.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 62

   * - offset
     - name
     - access
     - fields
   * - 0x140
     - QM_CTRL
     - RW, WO-A
     - [0] clear and start (WO-A), [6:4] select (beam), [11:8] window shift
       *n* (2^n crossings), [16] pattern check enable
   * - 0x144
     - QM_STATUS
     - RO
     - [0] done, [1] invalid (a defect touched the window), [2] busy
   * - 0x148
     - QM_JITTER
     - RO
     - [15:0] jitter in percent of the bit period, 8 fractional bits
   * - 0x14C
     - QM_HIST_SEL
     - RW
     - [5:0] histogram bin
   * - 0x150
     - QM_HIST_DATA
     - RO
     - [23:0] count of the selected bin, saturating
   * - 0x154
     - QM_BIT_ERRORS
     - RO
     - bit errors against the test pattern
   * - 0x158
     - QM_ERROR_EVENTS
     - RO
     - error events against the test pattern
   * - 0x15C
     - QM_BITS
     - RO
     - bits compared

``QM_CTRL`` resets to 0x0000_0A00 and every other register of the monitor
resets to 0. A core reset leaves the monitor idle, so ``QM_STATUS`` reads 0
(neither busy nor done, and ``invalid`` clear), ``QM_HIST_SEL`` selects bin 0,
and ``QM_JITTER``, ``QM_HIST_DATA`` of every bin, ``QM_BIT_ERRORS``,
``QM_ERROR_EVENTS`` and ``QM_BITS`` read 0 until the first start. The window,
the jitter arithmetic, the histogram binning and the test pattern are given in
the quality monitor unit specification.

Preset table (0x800 to 0xFFF)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Preset *p* (0 to 7) holds a pre-equalizer coefficient set at
0x800 + 0x100\ *p* + 4\ *k* for *k* = 0 to 32 ([9:0], RW, format of
``PEQ_SHADOW``) and its cutoff code at 0x800 + 0x100\ *p* + 0x90 ([3:0], RW).
Other addresses in the range are unmapped. Coefficient *k* resets to 0x100 for
*k* = 0 and to 0 otherwise, and the cutoff code resets to 8.

Latencies
---------

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - figure
     - limit
     - value
     - defined in
   * - timing loop latency, ADC port to the first change of the NCO remainder
       or mu
     - 12 cycles
     - ``TIMING_LOOP_LATENCY``
     - *NCO, interpolator and timing loop*, section Latency
   * - detection latency L, post-equalized sample of a bit to the bit leaving
       the soft-output unit
     - 96 strobes
     - ``nrc_rdc1``: 64 strobes, L = D + F + 1 (D = 48, F = 15),
       ``DETECT_LATENCY``. ``nrc_rdc4``: 82 strobes, 64 + S + P (S = 10,
       P = 8), ``XTC_DETECT_LATENCY``. Both also in ``BUILD.detect_latency``
     - *Viterbi detector and soft-output unit*, section Latency and output
       timing, and *Inter-track crosstalk canceller*, section Detection
       latency
   * - framer look-ahead delay
     - at least the sync length plus twice the window, plus one bit
     - 47 bits, ``FRAMER_DELAY``, also in ``BUILD.framer_delay``
     - *Sync and framing*, section Delay line
   * - APB access, start of the access phase to ``pready_o``
     -
     - at most 5 ``pclk_i`` + 9 ``clk_i`` cycles
     - this document, APB transfers

Defect recovery
---------------

A defect holds the gain, offset, timing and LMS loops, and each loop resumes
from the state it had before the defect began (see the unit documents
*Front-end control*, *NCO, interpolator and timing loop* and *Adaptive
post-equalizer*). After a dropout of 200 to 5,000 bits that falls to 10 % of
the signal amplitude, every loop must have recovered within 100 channel bits
of the defect's end, with no slip, in at least 95 % of cases. The rule applies
at 4x and at 8x, at frequency offsets up to ±2 % and at the nominal SNR of
26 dB, and it is measured at the ports as follows.

SNR is 20 log10(A / s), where A is the signal amplitude of a long run measured
from the centre level at nominal gain, and s is the rms noise in the band up to
half the channel bit rate. The noise is white ahead of the front end, where s
is measured, and the anti-alias low-pass (see DAC codes) filters signal and
noise alike at code 8. The defect detector must work with its register
defaults from 20 dB to 32 dB SNR, as stated in the document *Front-end
control*.

Reference points
~~~~~~~~~~~~~~~~

Bits are counted in transmitted channel bits. The defect's start is the first
transmitted bit of the defect span, and the defect's end is the first
transmitted bit after it, where the signal is back at full amplitude. Bit
*n* after the end is transmitted bit end + *n*. The reference value of a
loop is taken over the 1,000 transmitted bits before the defect's start. For a
change of level that is not followed by a return (a level step), the reference
is instead taken over the last 1,000 bits of the observation, once the gain
loop has settled.

The testbench times every strobe from the NCO remainder in the cycle of the
strobe (see *NCO, interpolator and timing loop*, section NCO). The strobe's
instant is the start of its word plus ``base`` + ``mu``/256 pre-equalized
samples, converted to ADC samples. Strobes are counted from the reference
bits, so that strobe *m* decides transmitted bit *m* + *k* with *k* fixed
there. A strobe's phase is its instant less the transmission time of that bit,
in bits. A bit gained or lost by the timing loop therefore shows as a phase
error of about one bit. Constant pipeline delays drop out because only differences from the
reference are judged.

Recovery criteria
~~~~~~~~~~~~~~~~~

A loop has recovered within 100 bits when every measurement of it from bit
100 to bit 1,100 after the defect's end is inside its tolerance. Block
measurements tile that span, as 40 blocks of 25 strobes for the timing loop
and 4 blocks of 250 strobes for the LMS.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - loop
     - measurement
     - tolerance
   * - gain
     - ``gain_code_o`` at every transmitted bit
     - within 4 codes of the reference, the median code over the reference
       bits
   * - offset
     - ``offset_code_o`` at every transmitted bit
     - within 4 codes of the reference median
   * - timing
     - mean strobe phase over each block
     - within 0.15 bit of the reference, the mean strobe phase over the
       reference bits
   * - LMS
     - mean squared equalized error over each block. The error
       of a strobe is the post-equalizer output less the target level that
       the transmitted bits give at that strobe (the level of the *Adaptive
       post-equalizer* document, section Error, with the transmitted bits in
       place of the tentative decisions).
     - at most 1.5 times the reference, the mean squared error over the
       reference bits

In addition, the output stream must be free of errors from bit 100 to bit
1,100 after the end. Every bit matches the transmitted bit at the stream's
alignment and no bit in that span is erased. ``defect_o`` must have been
asserted for the defect, and the framer must not lose sync
(``EVENT.sync_lost`` stays clear).

Slips
~~~~~

The received stream is aligned to the transmitted bits by the sync marks, as
the ECC's frame alignment sees it. A slip is a bit gained or lost in the
received stream against the transmitted bits, so that the output bit that
follows transmitted bit *k* is no longer transmitted bit *k* + 1. A defect
caused a slip if any of the following holds for the frames that start between
the defect's start and bit 1,100 after its end:

* the frame does not start on the grid of the last frame before the defect,
  at a whole number of frame lengths from it;
* the frame carries ``tuser[1]`` (slip), ``tuser[2]`` (unsynchronized) or
  ``tuser[3]`` (truncated);
* a block of the timing measurement differs from the reference phase by half
  a bit or more, so that its strobes lie nearer a neighbouring bit (see
  Reference points).

A slip that the framer corrects at the next sync mark is still a slip, because
the ECC has already lost the frame in between.

Faded spans
~~~~~~~~~~~

The ECC corrects isolated errors but needs erasures for a burst, so the
errors that a fade leaves unerased must stay apart. Each beam erases two kinds
of span like a defect span, with the same guards.

* A fade span opens when the gain code stands ``SOVA.fade_rise`` codes or
  more above its baseline and the short average of the LMS error magnitude is
  at seven eighths of ``SOVA.fade_level`` or above. Once open, it lasts until
  the gain code falls back or the average falls below three quarters of
  ``fade_level``. The
  baseline is the gain code on the good signal, averaged over about 4,096 bits
  and held while a span of either kind is open. The rule and its cycle timing
  are given in *Beam datapath*, section Fade flag. It covers the errors of the
  faded signal while every loop is still locked.
* A reacquisition span starts when the front end releases the loops after the
  off-track budget (``drift_disable``), when the timing loop loses phase lock,
  when the short average of the LMS error magnitude reaches
  ``TIM_TRACK.reacq_level``, when one of the counts of large and moderate
  errors given in *Beam datapath*, section Fade flag, is met, or when the short
  average of the timing loop's phase error reaches a quarter bit while its long
  mean magnitude stays under an eighth of a bit (level 0 turns every test
  off). It ends when every enabled loop is locked again, no error test is met,
  and the framer has since accepted a sync mark, or has no grid to keep.
  A sync loss does not end it, so a span lasts until a mark is accepted and
  stays open while the marks cannot be read. With ``TIM_TRACK.reacq_confirm``
  set, a realignment or a mark accepted with a slip does not end it either,
  and the span lasts until a mark is found in its window with no slip. The
  rules and their cycle timing are given in *Beam datapath*, section
  Reacquisition flag.

A level change that leaves the SNR high opens no fade span because the error
stays low, and a steady low SNR opens none because the gain code stays near
its baseline.

From the fade's start to bit 1,000 after its end, no two unerased bit errors
may lie within 64 bits of each other. For any two unerased errors at
transmitted bits *p* < *q*, *q* - *p* must exceed 64. Bits are compared at the
alignment that the sync marks give each frame. The rule applies at 4x and at
8x to a fade to 40 % of the amplitude with edges of 2,000 bits or longer and
1,000 bits or more at full depth, at an SNR of 20 dB or more and a frequency
offset within +-2 %. Start and end are defined as in Reference points.
