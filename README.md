# Novelda-RDC

Novelda-RDC is an all-digital PRML read channel for optical archive drives. Each beam takes two
8-bit ADC samples per 600 MHz clock, closes the gain, offset and timing loops digitally, equalizes,
detects with a soft-output Viterbi detector and writes frames of channel bits, 6-bit LLRs and
erasure flags to an AXI4-Stream. Registers sit on a 32-bit APB4 slave with one interrupt.
`nrc_rdc1` has one beam. `nrc_rdc4` has four, each with a crosstalk canceller, and the beams
share the register bank, the calibration sequencer, the quality monitor and the head frequency.

```
nrc_beam, one per beam b

adc_i[b] -+-> nrc_fe_ctrl -------------------------> gain, offset and cutoff codes, defect_o[b]
          |
          +-> nrc_preeq -+-> nrc_timing --> nrc_nco       lanes of beams b-1 and b+1
                         |                     | strobes          |
                         +-> nrc_interp <------+-----------+      |
                         |      |                          v      v
                         |      +-> nrc_posteq --------> nrc_xtc ------> nrc_viterbi
                         |             ^                  |   ^              |
                         |             +---- error -------+   +- tentative --+
                         |                                                   v
                         +-> lanes to beams b-1 and b+1                   nrc_sova
                                                                             |
                             m_axis[b] <-- nrc_outbuf <-- nrc_framer <-------+

nrc_rdc4

     adc_i[0]        adc_i[1]        adc_i[2]        adc_i[3]
        |               |               |               |
   +----v----+     +----v----+     +----v----+     +----v----+
   | beam 0  |<--->| beam 1  |<--->| beam 2  |<--->| beam 3  |
   +---------+lanes+---------+lanes+---------+lanes+---------+
      |   |           |   |           |   |           |   |
 <====+===+===========+===+===========+===+===========+===+====>
     |              |                |                 |
 nrc_regbank    nrc_calseq       nrc_qmon        nrc_head_freq: H and aiding
     |          (acquisition,    (jitter and     to every timing loop, from
 nrc_apb_bridge  preset sweep)    errors)        loop state and framing events
     |
 APB4, irq_o
```

## Features

- PR(3,4,4,3) and other symmetric 4- or 5-tap targets, minimum run 2 or 3.
- Pre-equalizer on 34 multipliers, 17 taps at 4x or 33 at 8x, double-buffered banks.
- Cubic Farrow interpolator on a 24-bit NCO, zero-crossing phase detector, run-length pull-in.
- Gain and offset loops over a 26 dB VGA range, dropout and off-track holds with restore.
- 11-tap LMS post-equalizer and a SOVA detector at a constant latency, erasing defect spans.
- Sync window, flywheel and slip handling, and a two-frame output buffer.
- `nrc_xtc` cancels the crosstalk of each neighbour with 5 adaptive taps on the neighbour's
  lanes, interpolated at the beam's own strobes, at a skew of up to 8 bits either way.
- With aiding on (`HF_CTRL.aid_en`, set by firmware), `nrc_head_freq` pulls the beams in together and keeps every timing loop in a
  window around the head frequency H, which follows the beams that have confirmed their marks.

The specification is [doc/interface.rst](doc/interface.rst), with one document per unit under
[doc/units](doc/units). [doc/known_issues.rst](doc/known_issues.rst) holds the detail of every
figure below and everything that fails or is missed. The RTL and its file lists are in `rtl/`,
the testbenches and models in `dv/`, the flow setup in `syn/` and the register header in
`sw/include/nrc_regs.h`.

Release 1.0 has every feature of the first release, passes the six CI targets and the gate-level
check, and has no known data corruption or hang. The canceller and the head frequency are
later work.

## Running

The tools are Verilator 5, slang, Yosys, Verible, SymbiYosys, eqy, Python 3 with NumPy, SciPy
and pytest, and for layout the OpenROAD flow with ASAP7 and Icarus Verilog. CI runs, through
`.ci/run`,

```
make -k lint elab test coverage formal mutants
```

| target | runs |
|---|---|
| `lint`, `elab` | Verilator, slang and Verible, and the Yosys structural check, on both builds |
| `test`, `coverage` | unit and top-level tests with the bit-true replay, and their coverage |
| `formal`, `mutants` | SymbiYosys proofs and the mutant table |
| `campaign`, `acquire`, `accuracy` | dropouts, first sync and the RTL accuracy, outside CI |
| `xtalk`, `xtalk-rtl` | the canceller in the floating-point receiver and in `nrc_rdc4` |
| `synth`, `pnr`, `gate`, `gate-faults` | synthesis, unit layout and the netlist checks |

## Measured results

| figure | requirement | measured | target |
|---|---|---|---|
| timing-loop latency | at most 12 cycles | 11 cycles, 4x and 8x, 0 and +-2 %, every strobe alignment | `make test` |
| detection latency | constant, at most 96 bits | 64 (`nrc_rdc1`) and 82 (`nrc_rdc4`) strobes | `make test` |
| first sync from +-2 % | within 3,000 bits | missed, worst bit 2,448 (`nrc_rdc1`, 80 runs) and 2,027 (`nrc_rdc4`, 80 beams) at 64254e6; under the calibration sequencer at 8x and +1.14 % four listed seeds of `top4/acq_cal_phase_8x` fail a beam at the phase step (four attempts, see the known issues); aided calibration runs on a clean head pass in 8 of the 10 `top4/aided_cal_*` tests, and the two with the settle test miss phase lock by bit 820 | `make acquire`, `make test` |
| dropout recovery | 95 % within 100 bits, no slip | 99.5 % at 4x, 98.5 % at 8x, on the `nrc_rdc1` RTL of 64254e6 | `make campaign` |
| RTL against floating point | within 0.3 dB at 1e-3 | +0.01 dB at 4x, +0.06 dB at 8x, at 64254e6 | `make accuracy` |
| unerased errors in a fade | none within 64 bits | met by every fade test of `nrc_rdc1` and by `top4/fade_4x_20db` on every beam of `nrc_rdc4` (4x, 20 dB, low-pass bank) | `make test` |
| clock after routing | 600 MHz, WC and BC | every layout below; synthesis at faf5354 of `nrc_rdc1`, 263,606 cells +267.6 ps, and of `nrc_rdc4`, 1,220,597 cells +307.5 ps (-52.8 ps at 64254e6, before the decay path of the envelope was shortened); reset stages +1,561.5 and +1,560.1 ps recovery (WC), +25.9 and +31.8 ps removal (BC), flops on leaves alone +1,411.4 ps recovery and +41.9 and +52.1 ps removal | `make pnr`, `make synth` |
| gate-level check | one test, outputs known from X | on the `nrc_rdc1` netlist of faf5354 (263,606 cells): every `DFFASRHQNx1` has its set or reset tied high (18,746; 222 reset and 18,524 set), the reset and register check from X passes (31 registers), and `top/read_4x` on the flattened netlist passes its bit-true compare (717 beats), in a 38 min build; both planted faults caught on the release 1.0 netlist | `make gate`, `make gate-faults` |
| CI time | half an hour on 8 cores, two hours on 2 cores | missed, 2,106 s (35 min 6 s) for a clean-clone run of 6e7a1ce on 8 cores, 14,614 CPU seconds, so at least 122 minutes on 2 cores, not measured there, see the known issues | `.ci/run`, `make test`, `make formal`, `make mutants` |
| coverage | 90 %, every cover point | 99.9 % of lines (2,796 of 2,800) and 99.7 % of branches (2,290 of 2,298), 45 of 45 cover points, at 6e7a1ce with the moved exclusion of 8067985 | `make coverage` |
| formal | every proof passes | every proof passes, all unbounded but `apb_reset` (52 steps) | `make formal` |
| mutants | caught, two waived at most | 52 killed, 5 proved equivalent, 2 waived of 59 at 6e7a1ce, m59 in 577 s beside the other CI jobs under a CPU-time limit | `make mutants` |
| canceller, inner beam | within 0.5 dB of no crosstalk | missed, +4.38 dB (floating point, aided at the earlier reset value of `HF_PULL`, 0x0804_3653), +0.74 dB (RTL, not aided), see the known issues | `make xtalk`, `make xtalk-rtl` |
| canceller, RTL gap | within 0.3 dB | beam 1 -0.02 dB, beam 2 missed, see the known issues | `make xtalk-rtl` |
| canceller tap settling | within 20,000 bits | missed, up to 45,000 bits at 16 to 21 dB and only at the end of the run at 15 dB (floating point, aided), see the known issues | `make xtalk`, `make xtalk-rtl`, `make test` |
| no slip or exit from `TRACK` | none, 15 to 21 dB | missed, 0 to 85 slips and 0 to 4 exits per point, 442 and 12 in 42 points (floating point, aided), see the known issues | `make xtalk` |
| first sync under crosstalk | within 3,000 bits | missed, the sequencer fails beams in all 160 runs of the crosstalk grid at 4f2f936, see the known issues | `make acquire`, `make test` |
| forced loss of lock | erased, exit within the span | met at 26 dB in the tests, no unerased error in the lock loss and rate step tests of `nrc_rdc1` and the `top4/reacq_*` and lock loss cases of `nrc_rdc4` at 4f2f936; one `nrc_rdc1` step with `reacq_confirm` realigns late, see the known issues for it, for erasures on locked beams and for the slip test under crosstalk | `make test` |
| head frequency recovery | within the stated bound | missed, aided common steps leave bits wrong and unerased in `top4/hf_rstep_small_up` (20 bits after a +0.3 % step within the window of H), `top4/hf_rstep_small_down` (2) and `top4/hf_rstep_xt20` (1); `top4/hf_rate_step_1`, `_5`, `_6`, `_7`, `top4/hf_lock_loss_jump` and five other `top4/hf_rstep_*` steps recover late or not at all, from outer beams kept in spans, H outside the window after the pull-in, entry to `TRACK` off frequency and a late exit from `TRACK`, see the known issues | `make test` |
| aided cold start under crosstalk | first sync within 3,000 bits | missed at 26 dB in two of eight phasor cold starts (`top4/hf_phasor_8x_minus2_xtalk`, which slips after its first frame, and `top4/hf_phasor_4x_plus2_xtalk`, whose beam 0 sends its first frame at bit 3,419; the others have every first frame by bit 2,494), and under the calibration sequencer, which fails beams in the four `top4/hf_cold_*` cases at 15 and 26 dB; in `top4/hf_lock_loss_step_seed2` a beam enters `TRACK` 0.17 % off its track after the aided load and slips ten times, with two frames of 86 and 111 wrong bits carrying no flag, see the known issues | `make test` (`top4/hf_phasor_*`, `top4/hf_cold_*`) |

## Layout

Units are laid out one by one by `make pnr`, from one configuration and SDC, at 600 MHz on
`clk_i` and 100 MHz on `pclk_i`, and units past 40,000 cells at a reduced size. Every layout
routed with no DRC violation and no negative slack. A unit's reset port is constrained as the
output of the reset stage flop placed with it, and recovery at WC and removal at BC are timed
from it in the layouts made with the reset tree; older layouts predate that check. The flops on
a reset leaf that feeds no submodule (the beam's own logic, the NCO and the bus receiver) are
timed for recovery and removal by `make synth`. A layout is
stale when `git log` on the unit's module files shows a change of logic after the commit that
recorded the layout.

| unit | size | cells | WC setup | BC hold | WC recovery | BC removal | design |
|---|---|---|---|---|---|---|---|
| `nrc_nco` | full | 949 | +293.7 ps | +35.4 ps | +1,379.2 ps | +35.4 ps | 2e2581b |
| `nrc_timing` | `HF_EN` 1, `nrc_rdc4` | 20,856 | +56.9 ps | +30.0 ps | +1,036.3 ps | +30.0 ps | a793591 |
| `nrc_head_freq` | 4 beams | 10,681 | +208.7 ps | +23.3 ps | +1,019.7 ps | +23.3 ps | 56fae8e |
| `nrc_interp` | full | 5,365 | +194.5 ps | +27.1 ps | +1,385.3 ps | +27.1 ps | 2e2581b |
| `nrc_apb_bridge` | full | 342 | +6,683.1 ps | +27.7 ps | +9,693.6 ps | +38.1 ps | 2e2581b |
| `nrc_apb_receiver` | full | 375 | +823.7 ps | +30.4 ps | +1,359.0 ps | +32.0 ps | 2e2581b |
| `nrc_fe_ctrl` | full | 10,414 | +171.5 ps | +35.8 ps | +1,096.7 ps | +38.8 ps | faf5354 |
| `nrc_preeq` | full | 26,721 | +169.2 ps | +26.8 ps | +1,062.4 ps | +31.2 ps | f50a54d |
| `nrc_posteq` | TAPS 3, EXTERNAL_ERROR 1 | 16,538 | +381.6 ps | +33.7 ps | +1,016.6 ps | +37.3 ps | d7d0ca3 |
| `nrc_xtc` | TAPS 3 | 46,338 | +205.0 ps | +25.9 ps | +948.7 ps | +39.8 ps | d7d0ca3 |
| `nrc_viterbi_acs` | full | 12,975 | +506.2 ps | +35.1 ps | +1,004.3 ps | +35.1 ps | d7d0ca3 |
| `nrc_viterbi` | full | 25,115 | +450.1 ps | +32.7 ps | +1,000.8 ps | +81.7 ps | e0b141f |
| `nrc_sova_memory` | DEPTH 16 | 26,249 | +471.0 ps | +28.8 ps | +999.3 ps | +28.8 ps | 844d87e |
| `nrc_sova` | DEPTH 16 | 29,245 | +432.8 ps | +33.2 ps | +980.4 ps | +33.2 ps | 4d12196 |
| `nrc_beam_fade` | full | 2,072 | +770.5 ps | +36.4 ps | +1,254.2 ps | +36.4 ps | 4f2f936 |
| `nrc_framer` | full | 5,989 | +434.6 ps | +23.8 ps | +1,008.9 ps | +36.6 ps | d7d0ca3 |
| `nrc_outbuf` | full | 9,890 | +481.2 ps | +8.3 ps | +1,156.4 ps | +34.2 ps | d7d0ca3 |
| `nrc_qmon` | full | 13,472 | +8.0 ps | +34.4 ps | +1,000.8 ps | +34.6 ps | 844d87e |
| `nrc_calseq` | full | 3,635 | +17.6 ps | +36.3 ps | +1,043.9 ps | +36.3 ps | d7d0ca3 |
| `nrc_regbank` | 2 beams, `nrc_rdc4` | 33,000 | +114.3 ps | +32.5 ps | +830.1 ps | +62.0 ps | a793591, before the present reset value of `HF_PULL` |