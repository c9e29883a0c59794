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
  oversampled data, run-length frequency pull-in and a second-order loop that coasts on a slow
  frequency average during defects.
- Gain and offset loops to 8-bit DAC codes over a 26 dB VGA range, dropout and off-track
  detection on the input-referred amplitude, and snapshot restore of every loop on a defect.
- 11-tap LMS post-equalizer fed by tentative decisions at depth 8.
- Radix-4 Viterbi detector with a two-cycle ACS at one bit per cycle, modulo path metrics, and a
  register-exchange SOVA with a run-length guard, at a constant detection latency.
- Sync detection with window, flywheel and slip handling, fixed-length frames, and a two-frame
  output buffer that flags overflow in band.

The specification is [doc/interface.rst](doc/interface.rst), with one document per unit under
[doc/units](doc/units). The plan's review is [doc/design_review.rst](doc/design_review.rst), the
top-level test plan [doc/test_plan.rst](doc/test_plan.rst), and everything that fails, is missed
or is not built yet is listed in [doc/known_issues.rst](doc/known_issues.rst).

## Repository

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog, one folder per unit group, file lists `rtl/nrc_rdc1.f` and `rtl/nrc_rdc4.f` |
| `dv/` | unit testbenches (`dv/unit`), top-level testbench (`dv/top`), Python models (`dv/model`), test inputs (`dv/tests`) |
| `doc/` | specification, unit documents, review, test plan, known issues |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |
| `sw/include/nrc_regs.h` | register header for software |

## Running

The tools are Verilator 5, slang, Yosys with `read_slang`, Verible, SymbiYosys, Python 3 with
NumPy, SciPy and pytest, and for `make synth` the OpenROAD flow scripts with the ASAP7 platform.
The test command, as CI runs it, is

```
make lint && make -j2 elab && make test && make mutants
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, Verible format check |
| `make elab` | Yosys reads each build and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | every unit and top-level test on fixed seeds with assertions on, and the model self-checks |
| `make mutants` | the planted one-line faults of the units with their own testbenches, each run against its test |
| `make formal` | the SymbiYosys proofs (outside CI) |
| `make coverage` | line, branch and cover-point coverage of the RTL over every test (outside CI) |
| `make accuracy` | BER of the bit-true chain against the floating-point receiver (outside CI) |
| `make synth` | synthesis on ASAP7 and slow-corner timing of `SYN_TOP` (default `nrc_rdc1`) |

## Measured results

| figure | requirement | measured | make target |
|---|---|---|---|
| timing-loop latency, ADC port to the first change of the NCO phase or mu | at most 12 cycles | 11 cycles worst case, 4x and 8x, 0 and +-2 % offset, every strobe alignment | `make test` (`top/timing_latency_*`) |
| detection latency | constant, at most 96 bits | 64 strobes, constant at 4x and 8x | `make test` (`top/detect_latency_4x`, `_8x`) |
| first frame from +-2 % offset and random phase, 2,048-bit frames | within 3,000 bits | bit 1,745 at +2 % and bit 1,765 at -2 % (one seed each) | `make test` (`top/acq_plus2`, `top/acq_minus2`) |
| bit errors, PR(3,4,4,3) channel at 30 dB | | 0 errors in 11,264 bits at 4x and in 7,411 bits at 8x | `make test` (`top/read_4x`, `top/read_8x`) |
| bit-true chain against the floating-point model at BER 1e-3 | within 0.3 dB | crosses 1e-3 at 16.9 dB against 17.3 dB for the floating-point receiver, which loses whole blocks to its own slips near 17 dB; 4.2e-4 against 3.3e-4 at 18 dB (192,000 counted bits of 2e5 per point) | `make accuracy` |
| clock on ASAP7 | 600 MHz, slow and fast corners, after routing | after synthesis only: worst slack +365 ps at 1,667 ps on the slow corner (no placement, ideal clocks), 254,000 cells for `nrc_rdc1`; routing not run | `make synth` |
| mutants | every planted fault caught | 12 of 12 caught in the units with their own testbenches; the 18 rows of top-level units not run | `make mutants` |
| formal | proofs first | 10 of 11 proofs pass, `apb_progress` undecided (see [doc/formal.rst](doc/formal.rst)) | `make formal` |

Place and route, the 200-dropout campaign and the coverage figure of the current tree have not
been measured; [doc/known_issues.rst](doc/known_issues.rst) lists these with every failing test.
