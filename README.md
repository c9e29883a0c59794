# Novelda-RDC

Novelda-RDC is an all-digital PRML read channel for optical archive drives. Each beam takes two
8-bit ADC samples per 600 MHz clock, closes the gain, offset and timing loops digitally, equalizes,
detects with a soft-output Viterbi detector and writes framed beats of channel bits, 6-bit LLRs and
erasure flags to an AXI4-Stream for the drive's LDPC decoder. Registers sit on a 32-bit APB4 slave
with one interrupt. Two builds share one core: `nrc_rdc1` with one beam and `nrc_rdc4` with four.

```
                     +----------------------------- nrc_beam (one per beam) ------------------------------+
  adc_i[1:0] ------->| ADC reg --+--> nrc_preeq --+--> nrc_nco --> nrc_interp --> nrc_posteq --> nrc_viterbi |
                     |           |   17/33 taps   |        ^                        ^    |          |        |
                     |           |                +--> nrc_timing                   |    +--- tentative bits  |
                     |           v                                                   |               |        |
  gain, offset,  <---| nrc_fe_ctrl (trackers, gain and offset loops, defects, holds)  |           nrc_sova     |
  cutoff, defect     |                                                               |               |        |
                     |                       AXI4-Stream <-- nrc_outbuf <-- nrc_framer <-------------+        |
                     +--------------------------------------------------------------------------------------+
  APB4 (pclk_i) <--> nrc_apb_bridge <==> nrc_regbank (clk_i) <==> settings and status of every beam ; irq_o
```

## Features

- PR(3,4,4,3) and other symmetric 4- or 5-tap integer targets, minimum run 2 or 3.
- Oversampled digital pre-equalizer with 34 Booth multipliers and two Wallace trees: 17 taps on
  both samples at 4x, 33 taps at one output per cycle at 8x, double-buffered coefficient banks
  and a cutoff-code swap that waits for the AFE latency.
- Cubic Farrow interpolator driven by a 24-bit NCO, with a zero-crossing phase detector on the
  oversampled data, run-length frequency pull-in and a second-order loop that coasts during
  defects on a frequency measured from its own strobes.
- Gain and offset loops to 8-bit DAC codes over a 26 dB VGA range, dropout and off-track
  detection on a bit-averaged input-referred amplitude with programmable no-signal levels, and
  snapshot restore of every loop on a defect.
- 11-tap LMS post-equalizer fed by tentative decisions at depth 8.
- Radix-4 Viterbi detector with a two-cycle ACS at one bit per cycle, modulo path metrics, and a
  register-exchange SOVA with a run-length guard, at a constant detection latency. Bits are
  erased over defect spans, over fades that weaken the signal while the loops stay locked
  (judged on the gain code and the LMS error), and over the spans in which the loops acquire
  lock again after a fade or a loss of phase lock.
- Sync detection with window, flywheel and slip handling, fixed-length frames, and a two-frame
  output buffer that flags overflow in band.
- Every beam stays idle after reset until firmware sets its enable.

The specification is [doc/interface.rst](doc/interface.rst), with one document per unit under
[doc/units](doc/units). The plan's review is [doc/design_review.rst](doc/design_review.rst), the
top-level test plan [doc/test_plan.rst](doc/test_plan.rst), and everything that fails, is missed
or is not built yet is listed in [doc/known_issues.rst](doc/known_issues.rst).

## Repository

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog, one folder per unit group, file lists `rtl/nrc_rdc1.f` and `rtl/nrc_rdc4.f` |
| `dv/` | unit testbenches (`dv/unit`), top-level testbenches (`dv/top`, `dv/top4`), RTL accuracy run (`dv/accuracy`), gate-level check (`dv/gate`), proofs (`dv/formal`), mutants (`dv/mutants`), Python models (`dv/model`), test inputs (`dv/tests`) |
| `doc/` | specification, unit documents, review, test plan, proofs, mutants, coverage, known issues |
| `syn/` | OpenROAD flow configuration, constraints and report check for ASAP7 |
| `sw/include/nrc_regs.h` | register header for software |

## Running

The tools are Verilator 5, slang, Yosys with `read_slang`, Verible, SymbiYosys with yices and
ABC, eqy, Python 3 with NumPy, SciPy and pytest, and for `make synth`, `make pnr` and `make gate`
the OpenROAD flow scripts with the ASAP7 platform and Icarus Verilog. The test command, as CI
runs it through `.ci/run`, is

```
make -k lint elab test coverage formal mutants
```

`.ci/run` starts the mutants niced in the background, where they use the cores that the other
targets leave idle, and prints the wall time of each target.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, Verible format check |
| `make elab` | Yosys reads each build and fails on a latch, combinational loop, undriven or multiply driven net, or a signal its front end ties to x |
| `make test` | every unit and top-level test on fixed seeds with assertions on, from one coverage build per testbench, with the bit-true replay of every beam of both builds, and the model self-checks |
| `make coverage` | line, branch and cover-point coverage from the data of the last `make test` (no test run) |
| `make formal` | the SymbiYosys proofs, side by side |
| `make mutants` | every row of the mutant table against its catching test, or an eqy proof |
| `make campaign` | 200 seeded dropouts on the `nrc_rdc1` RTL (`CAMPAIGN_MODE=8x` for 8x), outside CI |
| `make acquire` | first sync from +-2 % and random phase on `nrc_rdc1` at 4x and 8x and `nrc_rdc4` under calibration, 20 seeds each, outside CI |
| `make accuracy` | the `nrc_rdc1` RTL and the floating-point receiver on the same channel waveforms, gap at BER 1e-3, outside CI |
| `make synth` | synthesis on ASAP7 and slow-corner timing of `SYN_TOP` (default `nrc_rdc1`) |
| `make pnr UNIT=<module>` | place and route of one unit with the stock flow, WC and BC sign-off and a report check |
| `make gate` | the synthesized `nrc_rdc1` netlist: set and reset ties and the two cell models of `DFFASRHQNx1`, reset from X, control outputs and register reads in Icarus, then `top/read_4x` against the bit-true model in Verilator (`GATE_FAULT=<name>` runs it on a copy with one planted fault) |
| `make gate-faults` | each planted fault of `dv/gate/faults.tsv` on its own copy of the netlist, every one must fail `make gate` in the check its row names |

## Measured results

| figure | requirement | measured | make target |
|---|---|---|---|
| timing-loop latency, ADC port to the first change of the NCO phase or mu | at most 12 cycles | 11 cycles worst case, 4x and 8x, 0 and +-2 % offset, every strobe alignment | `make test` (`top/timing_latency_*`) |
| detection latency | constant, at most 96 bits | 64 strobes, constant at 4x and 8x | `make test` (`top/detect_latency_4x`, `_8x`) |
| first sync from +-2 % offset and random phase | within 3,000 bits | worst first sync at bit 2,489 over 20 seeds each at +2 % and -2 % on `nrc_rdc1` at 4x and 8x and 40 beams on `nrc_rdc4` under calibration, no beam failed by the calibration sequencer, on the design before the fade flag and the registered preset read, which change neither the loops nor the acquisition steps; at 20 dB with a pre-equalizer bank designed for the channel, phase lock at bits 443 to 716 and every first sync at the mark at bit 960 in 20 runs at 4x and 8x and +-2 % (the pass-through reset bank does not lock at 8x and 20 dB, see the known issues) | `make acquire`, `make test` (`top/acq20_*`) |
| dropout recovery, 200 dropouts of 200 to 5,000 bits to 10 %, 26 dB | 95 % within 100 bits, no slip | 199 of 200 (99.5 %) at 4x and 197 of 200 (98.5 %) at 8x (`CAMPAIGN_MODE=8x`), offsets across +-2 %, misses listed in the known issues, on the design before the fade flag and the registered preset read, which change neither the loops nor the detected bits | `make campaign` |
| bit-true RTL against the floating-point model at BER 1e-3 | within 0.3 dB | 4x: RTL 15.22 dB against 15.21 dB (+0.01 dB; +0.23 dB at 1e-4); 8x: RTL 15.17 dB against 15.11 dB (+0.06 dB; +0.04 dB at 1e-4); 205,824 or 205,952 counted bits per point, 15 to 18 dB, on the design before the fade flag and the registered preset read, which change no detected bit | `make accuracy ACCURACY_SNR="15 16 17 18"` |
| errors left unerased in a fade to 40 % | no two within 64 bits, from the start of the fade to 1,000 bits after it (specification) | met by `top/fade_8x`, `top/fade_4x`, `top/fade_slow_20db`, `top/fade_slow_20db_8x`, `top/fade_slow_minus2`, `top/fade_edge_20db` and the fade cases on two further channel seeds at each ratio; missed by `top/fade_slow_plus2` (4x, 20 dB, +2 %, three errors within 93 bits after phase lock returns) and `top/fade_8x_20db` (8x, 20 dB, two errors 30 bits apart before off-track is flagged), after two designs of the erasure (known issues); since release 1.0 `top/fade_slow_plus2` passes, with reacquisition spans that end only on a mark accepted after the loops lock | `make test` |
| clock on ASAP7 | 600 MHz, slow and fast corners, after routing | routed with no DRC violation and no negative setup or hold slack at WC and BC for every unit laid out (table below), `nrc_regbank` on its third layout with `TIM_TRACK`; after synthesis of the current design `nrc_rdc1` has 257,936 cells and worst slack +214.5 ps and `nrc_rdc4` 905,455 cells and +188.2 ps, at the slow corner | `make pnr`, `make synth` |
| gate-level check | netlist passes one top-level test, outputs known from X | on the netlist of the current design (257,936 cells), from X in Icarus every control output is known after reset and ID and 26 global registers read their header values, every `DFFASRHQNx1` flip-flop has set or reset tied high (18,232 instances), and `top/read_4x` on the netlist flattened into the ASAP7 Liberty cell functions passes its bit-true compare (717 beats, every bit, LLR and flag equal to the model), in a 45 min 43 s build and run at 11.0 GB peak; the earlier netlist failed the compare by LLRs off by 1 to 4, from post-equalizer registers that the synthesis front end tied to x (review row DR-32); `make gate-faults` on this netlist: both planted faults fail `make gate` in the check their rows name (`frame_len_reset` by the Icarus register check, `llr_inverted` by `top/read_4x`, LLR -32 at beat 0) | `make gate`, `make gate-faults` |
| CI time | half an hour on 8 cores, within 120 minutes on 2 cores | on a clean clone of the tree before the model-test stub correction and the later document changes (empty HOME), beside a gate-level build of 11 GB on the 8-core machine: lint and elab 33 s, test 999 s (583 tests: 571 passed, 9 known failures, and 3 model tests that failed on a test stub that a merge had left without the canceller's tick argument, corrected in the next commit, after which the model tests pass but the listed one), coverage 5 s, formal 740 s, mutants 3,001 s beside them, about 51 minutes in all; 59 min 34 s on 2 cores (`taskset`) on an earlier tree with fewer tests | `.ci/run` |
| coverage | 90 % of lines and branches, every cover point | 99.7 % of lines (2,288 of 2,295), 99.7 % of branches (1,931 of 1,937), 20 of 20 cover points, with every exclusion of the coverage document, `nrc_xtc` included; not reached: two post-equalizer lines, five lines and two branches of the canceller, and one packer queue arm | `make coverage` |
| formal | proofs first | every proof passes, `hold_timing` with the new lock fields free, all unbounded except `apb_reset` (bounded at 52 steps, past the 50 steps of its reset-epoch case) | `make formal` |
| mutants | every planted fault caught, at most two waived | 27 killed, 1 proved equivalent, 2 waived, 0 open of 30 deliberate test bugs, in the `.ci/run` above; no rows drawn yet on the lock changes or on `nrc_xtc` | `make mutants` |

Unit layouts with `make pnr`, 600 MHz on `clk_i` and 100 MHz on `pclk_i`. The soft-output
path memory and the post-equalizer are past 40,000 cells each at full size, so they run at a
reduced size through a parameter: `nrc_sova_memory` with `UNIT_PARAMS="DEPTH 16"` and
`nrc_posteq` with `UNIT_PARAMS="TAPS 3"`. `nrc_viterbi_acs`, `nrc_regbank` and `nrc_outbuf`
are laid out at 25 % core utilization instead of 40 %, because of their port count or the
output buffer memory. The layouts of `nrc_timing`, `nrc_qmon`, `nrc_calseq`, `nrc_framer` and
`nrc_fe_ctrl` and `nrc_posteq` are of the release 1.0 design. `nrc_regbank` was laid out with
`TIM_TRACK`, before the canceller decode of `nrc_rdc4` was added, and `nrc_timing` before its
exit threshold and ceiling. The earlier
`nrc_posteq` layout (9,627 cells, +576.0 ps) was of a netlist that had lost its last tap to the
fault of review row DR-32. `nrc_beam`, with the reacquisition and fade flags,
and the soft-output unit around the path memory are covered by `make synth` only.

| unit | size | cells | WC setup WNS | BC hold WNS | router DRC | state |
|---|---|---|---|---|---|---|
| `nrc_nco` | full | 967 | +269.6 ps | +45.1 ps | 0 | pass |
| `nrc_timing` | full | 11,309 | +162.2 ps | +37.1 ps | 0 | pass |
| `nrc_interp` | full | 5,365 | +193.4 ps | +27.9 ps | 0 | pass |
| `nrc_apb_bridge` | full | 342 | +6,683.1 ps | +27.7 ps | 0 | pass |
| `nrc_fe_ctrl` | full | 8,930 | +148.6 ps | +36.0 ps | 0 | pass |
| `nrc_viterbi_acs` | full | 12,975 | +472.9 ps | +38.4 ps | 0 | pass |
| `nrc_apb_receiver` | full | 375 | +907.8 ps | +30.7 ps | 0 | pass |
| `nrc_calseq` | full | 3,606 | +374.2 ps | +35.8 ps | 0 | pass |
| `nrc_framer` | full | 6,038 | +413.1 ps | +25.2 ps | 0 | pass |
| `nrc_qmon` | full | 13,472 | +41.1 ps | +35.9 ps | 0 | pass |
| `nrc_outbuf` | full | 9,890 | +493.7 ps | +8.4 ps | 0 | pass |
| `nrc_posteq` | TAPS 3 | 16,111 | +354.0 ps | +23.6 ps | 0 | pass |
| `nrc_preeq` | full | 26,721 | +188.8 ps | +23.7 ps | 0 | pass |
| `nrc_sova_memory` | DEPTH 16 | 26,249 | +461.8 ps | +35.8 ps | 0 | pass |
| `nrc_regbank` | full | 28,078 | +33.2 ps | +32.2 ps | 0 | pass, with `TIM_TRACK`, before the canceller decode of `nrc_rdc4` (the first layout missed WC setup by 83.6 ps on the preset table read, since registered) |

## Release

This is release 1.0. Every feature of the first release is built and tested at the top level,
CI runs all six targets, the synthesized `nrc_rdc1` passes its gate-level check, and no known
data corruption or hang remains. The figures above are the release 1.0 figures. What is
missed or not measured is listed in [doc/known_issues.rst](doc/known_issues.rst), chiefly:

- The rule for errors left unerased in a fade is missed at two of its conditions after two
  designs of the erasure: `top/fade_slow_plus2` (4x, 20 dB, +2 %, three errors after phase
  lock returns) and `top/fade_8x_20db` (8x, 20 dB, two errors 30 bits apart before off-track is
  flagged). These are channel errors with their LLRs, not corrupted data.
- Since the release, `make gate-faults` has passed on the release netlist, and `nrc_regbank`
  has been laid out again with the fade fields of `SOVA` and `TIM_TRACK`.


## Inter-track crosstalk canceller (later work, in progress)

The canceller `nrc_xtc` of `nrc_rdc4` is specified in [doc/units/xtc.rst](doc/units/xtc.rst)
and in the canceller rows of the beam window. Every beam of `nrc_rdc4` holds a canceller between
the post-equalizer and the detector. The beams exchange their pre-equalized lanes through
registers, each canceller forms its references with two interpolators driven by its own beam's
strobes, the post-equalizer adapts from the canceller's error, and the detector counts its
strobes on the canceller's ticks, so `nrc_rdc4` has a constant detection latency of 82 strobes
(`BUILD.detect_latency`). The canceller registers are decoded in every beam window, and the
calibration sequencer holds the cancellers off during a run and switches them on at its end.
The bit-true model of `nrc_rdc4` has the canceller, and the replay of every beam stays exact in
every top-level test but `top4/xtc_calibrate`. `nrc_rdc1` has no canceller and is unchanged.

Each beam's timing loop must hold lock on its uncancelled signal, because the canceller learns
only on correct strobes. `TIM_TRACK` gives the exit from `TRACK` its own threshold and a
ceiling of up to 1,023 crossings, the frequency detector's off-grid test its own threshold, and
a reacquisition span that opens on a high LMS error. `TRACK` is entered with the counter at
its ceiling, and a reacquisition span now ends only when the framer has accepted a mark after
the loops lock, so a stream that slipped a bit is erased up to the mark that shows it. The
reset values keep the loop of `nrc_rdc1` as it was. The settings for the crosstalk channel and
what was measured to choose them are in [doc/units/timing.rst](doc/units/timing.rst), section
Lock under crosstalk. On the crosstalk channel the loop still slips, and no error level
separates a locked beam from a mistimed one, so several figures below are missed (see the
known issues). Not done yet: synthesis of `nrc_rdc4` with the cancellers, the layout of
`nrc_xtc`, mutants on the new logic, and the RTL figures of the canceller.

| figure | requirement | measured | make target |
|---|---|---|---|
| inner beam, each neighbour at -16 dB, BER 1e-3 with the canceller | within 0.5 dB of the channel without crosstalk | missed: floating-point receiver on each beam's own timing loop with the crosstalk lock settings, 16.07 dB against 15.17 dB without crosstalk (+0.90 dB), about 203,800 counted bits per point, T = 5; the 15 dB point lost the bit grid and slips raise the BER at 18 to 20 dB; outer beams do not reach 1e-3 in 15 to 21 dB (best 1.03e-3) | `make xtalk XTALK_JOBS=3` |
| taps converge from zero | within 20,000 bits | 4,000 to 16,000 bits in the floating-point receiver where the bit grid holds | `make xtalk XTALK_JOBS=3` |
| no slip and no exit from `TRACK`, 15 to 21 dB, canceller off and on | none in 2x10^5 bits per point | missed: 270 slips and 92 exits over 42 points of three beams | `make xtalk XTALK_JOBS=3` |
| every beam of `nrc_rdc4` in `TRACK` and at first sync under calibration, +-2 %, 4x and 8x, 15 and 26 dB | within 3,000 bits | missed at 15 dB (`TRACK` at bits 1,253 to 1,927, first frame of beam 0 at 3,612); 8x, -2 %, 26 dB passes on its suite seed (first frames at bits 1,400 to 1,773) and fails on seeds 2 and 4; 20-seed grid not run | `make test` (`top4/xtalk_acq_*`), `make acquire` |
| forced loss of lock, no unerased error to the end of the span, exit from `TRACK` within the stated span | as stated | `nrc_rdc1` at 26 dB with `reacq_level` 40: half-bit jumps at 4x and 8x pass, 1.5 % bit-rate steps leave 26 (4x) and 5 (8x) unerased errors before the span opens, exits within the span; `nrc_rdc4` with crosstalk: 11 and 5,710 unerased errors, no usable error level | `make test` (`top/lock_loss_*`, `top4/lock_loss_*`) |
| bit-true RTL against the floating-point receiver with the canceller | within 0.3 dB | not measured, the beams of `nrc_rdc4` do not hold lock on the crosstalk channel | |
