# RTL accuracy

The accuracy measurement runs the `nrc_rdc1` RTL and the floating-point receiver (`dv/model/float_rx.py`) on the same channel waveforms and compares the SNR at which each reaches a BER of 1e-3. On PR(3,4,4,3) with minimum run three the RTL must stay within 0.3 dB of the floating-point receiver there, with at least 2x10^5 counted bits per point for each receiver, at 4x and at 8x.

## Testbench

`tb_accuracy.sv` instantiates `nrc_rdc1` with the analog front-end model of the top-level testbench (`dv/top/nrc_afe_model.sv`) and reuses the bus driver and stream sink of `nrc_tb_pkg`. It is built once and run once per point. After both resets it makes the register set-up of the top-level reads, writes the pre-equalizer taps to `PEQ_SHADOW`, swaps them in with the chosen cutoff code, enables the beam and starts the waveform. It then reads `PEQ_ACTIVE` back and stops with an error if any tap differs from the one written. Every accepted beat is written to the beats file, and the run ends 600 cycles after the waveform is exhausted.

| plusarg | meaning |
|---|---|
| `+wave=FILE` | channel waveform written by `channel.py` |
| `+taps=FILE` | pre-equalizer codes, one 10-bit value per line |
| `+beats=FILE` | accepted beats, in the format of the top-level beat trace |
| `+mode=0\|1` | 4x or 8x (`CTRL.mode`) |
| `+sync=HEX` | `SYNC_PATTERN` value (default F000FFF0) |
| `+cutoff=N` | cutoff code sent with the swap (default 15) |
| `+traces=DIR` | also write `adc.trace` and `regs.trace` for `dv/model/compare.py` |
| `+max_cycles=N` | watchdog |

The taps are the Wiener fit that the floating-point receiver uses, rounded to the 10-bit code (1.0 is 256). The cutoff code defaults to 15, because the one-pole filter of the front-end model is then about 1 GHz wide and leaves the waveform nearly untouched. The floating-point receiver sees no such filter.

## Running

```
make accuracy
```

`run.py` synthesizes each channel case, writes the waveform and taps, runs the testbench and the floating-point receiver as separate jobs, and prints one table per oversampling ratio. Both receivers get the samples rounded to the four decimals of the waveform file.

| variable | default | meaning |
|---|---|---|
| `ACCURACY_CASE` | `dv/tests/cases/pr3443_nominal.json` | channel case |
| `ACCURACY_SNR` | 15 16 17 18 19 20 | SNR points in dB |
| `ACCURACY_OSR` | 4 8 | oversampling ratios |
| `ACCURACY_BITS` | 200000 | counted bits required per point and receiver |
| `ACCURACY_JOBS` | `nproc` | points run in parallel |

Each channel carries 12,000 bits more than the counted ones, to cover acquisition and the detection latency. A point that counts fewer bits fails. The SNR at a BER of 1e-3 is interpolated linearly in log BER between the two points that bracket it. The target fails when either curve is not bracketed or when the gap exceeds 0.3 dB either way. The gap at 1e-4 is printed and marked when it exceeds 0.3 dB, but does not fail the target. The report is also written to `build/accuracy/accuracy.txt`, and the files of each point are kept in `build/accuracy/points/`.

## Error count

Both receivers are scored by `float_rx.count_errors`. Counting starts at transmitted bit 6,000 or 2,000 bits after lock, whichever is later. The RTL stream starts on a sync mark, so its first streamed bit is taken as the lock point. The framer can find that mark while the timing and LMS loops are still settling, and the head of the stream is then mostly wrong. The mark is therefore chosen among the first eight by matching 1,024 streamed bits at the point where counting starts, with a shift of up to 32 bits allowed for an early slip. From there every bit is compared in chunks of 128. A chunk with more than 16 wrong bits starts a search for a new alignment within one frame (1,024 bits), so that a slip, or a frame the framer cuts short, costs the bits gained or lost and the wrong bits around it instead of the rest of the run. Erased bits are compared like any other.

## Results

Measured with `make accuracy ACCURACY_SNR="15 16 17 18" ACCURACY_JOBS=3` on the default case, on the design with the `TIM_TRACK` fields and the grid-confirmed end of a reacquisition span. Every point counted 205,824 or 205,952 bits for each receiver, and neither receiver slipped. The RTL stream opened at the mark of bit 754 in every run except 8x at 15 dB, where it opened one frame later, at the mark of bit 1,778. Both marks lie before the counted bits.

| SNR (dB) | 4x floating point | 4x RTL | 8x floating point | 8x RTL |
|---|---|---|---|---|
| 15 | 1.24e-3 | 1.25e-3 | 1.11e-3 | 1.20e-3 |
| 16 | 4.32e-4 | 4.42e-4 | 4.32e-4 | 4.13e-4 |
| 17 | 8.26e-5 | 1.12e-4 | 1.21e-4 | 1.36e-4 |
| 18 | 3.89e-5 | 4.37e-5 | 2.43e-5 | 1.94e-5 |

| OSR | BER | floating point | RTL | gap |
|---|---|---|---|---|
| 4x | 1e-3 | 15.21 dB | 15.22 dB | +0.01 dB |
| 8x | 1e-3 | 15.11 dB | 15.17 dB | +0.06 dB |
| 4x | 1e-4 | 16.88 dB | 17.12 dB | +0.23 dB |
| 8x | 1e-4 | 17.12 dB | 17.16 dB | +0.04 dB |

The RTL stays within 0.3 dB of the floating-point receiver at both ratios, so the target passes. The crossings are those of the release 1.0 run. The per-point table recorded before differed only at 8x, where the stream opened at bit 754 at 15 dB and the RTL made 84 errors at 16 dB instead of 85.

## Crosstalk run of nrc_rdc4

`make xtalk-rtl` runs the `nrc_rdc4` RTL on the four-track channel of `make xtalk` and sets each beam beside the floating-point receiver on the same rounded samples. Each neighbour leaks in at -16 dB with the skews, rate differences, response width and sign of `dv/model/xtalk.py`, and every beam runs on its own timing loop. For each SNR point one channel run gives the four waveforms, and the RTL reads them twice, once with the canceller on and once with it off. The floating-point receiver runs each beam alone with the same settings and with its canceller on or off.

### Testbench

`tb_xtalk.sv` instantiates `nrc_rdc4` with one front-end model, stream sink and stream checker per beam. It is built once into `build/xtalk-rtl/obj/sim`. After both resets it writes the registers as firmware would, with every beam disabled:

1. `CTRL` with the mode, `SYNC_PATTERN`, and `FRAME_LEN` of 64 beats.
2. `TIM_GAIN`, `TIM_LOCK` and `TIM_TRACK` with the crosstalk settings of the timing unit document, section Lock under crosstalk (the `LOCK_SETTINGS` of `xtalk.py`). The other fields keep their reset values.
3. In each beam window the bank of the head into `PEQ_SHADOW`, a swap with cutoff code 15, `XTC_SKEW` and `XTC_CTRL` with subtract and adapt set (or at its reset value for the run without the canceller).
4. `CTRL` with every beam enabled, then the waveforms start.

The canceller therefore adapts from zero taps from the first strobe, as in the floating-point receiver. The testbench then reads `STATUS` of each beam in turn for the whole run and logs every change of bits [5:0]. Every 1,000 bits it also reads every tap of every present neighbour. A round of four status reads takes about 60 bits at 4x and the tap reads about 450 bits, so an exit from `TRACK` that is shorter than that can be missed. At the end it reads the framer counters.

| plusarg | meaning |
|---|---|
| `+wave0` to `+wave3` | waveform of each beam, written by `channel.py` |
| `+beats0` to `+beats3` | accepted beats of each beam, in the format of the top-level beat trace |
| `+skew0` to `+skew3` | `XTC_SKEW` value of each beam, hex |
| `+xtc_ctrl=HEX` | `XTC_CTRL` value of every beam |
| `+tim_gain`, `+tim_lock`, `+tim_track` | timing registers, decimal |
| `+taps=FILE` | pre-equalizer codes, one 10-bit value per line |
| `+log=FILE` | start cycle, status changes, tap reads and counters |
| `+tap_period=N` | core cycles between tap reads (2,000, which is 1,000 bits at 4x) |
| `+mode=0\|1`, `+sync=HEX`, `+cutoff=N`, `+max_cycles=N` | as in `tb_accuracy` |

All four beams load the bank that `float_rx.design_preeq` fits for the channel of beam 1, because the reference of a neighbour passes that neighbour's own pre-equalizer. The floating-point receiver designs its own bank for each beam and uses it for the references too.

The skew field of a neighbour is -round(s) for a channel skew of s bits, clamped to -8 to +8. Every neighbour of this channel lies within that reach. The floating-point receiver takes the unrounded skews.

### Counting and figures

Every beam is scored as in `make accuracy`. The stream is aligned on the sync mark that best matches 1,024 streamed bits where counting starts, counting starts at bit 6,000 or 2,000 bits after the stream opens, and `float_rx.count_errors` compares every later bit in chunks of 128 with a new alignment searched after a chunk with more than 16 wrong bits. Erased bits are compared like any other, so an erased bit counts as an error when its hard decision is wrong. The floating-point receiver starts counting 2,000 bits after its frequency lock. Each channel carries 12,000 bits beyond the counted ones, and a point that counts fewer than `XTALK_RTL_BITS` bits fails.

| column | meaning |
|---|---|
| gap | SNR of the point less the SNR at which the floating-point curve of that beam reaches the RTL's BER, interpolated in log BER (shown only where the curve brackets it) |
| slips | alignment changes found by the error count |
| exits | exits from `TRACK` (RTL: `STATUS.phase_lock` falling in the polls, from the start of the run) |
| track | first bit in `TRACK` |
| settled | bit by which the canceller taps have settled |
| framer | frames that carry `tuser[1]` (slip), `tuser[2]` (unsynchronized) and `tuser[3]` (truncated), and `CNT_SLIPS` |

Settling follows the rule of the floating-point study: the end of the first window of 4,000 bits, stepped by 1,000 bits, after which no window holds a residual crosstalk power more than 1 dB above the mean of the last half of the run. The RTL's residual is not visible at its ports, so it is rebuilt from the tap reads. For each read the taps less their mean c over the last half of the run give d, and the residual power is F plus the sum over neighbours of d'Rd, where R is the autocorrelation of that neighbour's data through the target (3, 4, 4, 3). F is the crosstalk that no tap setting removes. It is taken as F = f / (1 - f) times the sum of c'Rc, where f is the fraction of the crosstalk power that the floating-point canceller leaves on the same beam at 40 dB over 60,000 bits, with its windows placed where the RTL's clamped skew fields put them. The floating-point figure beside it is the study's own rule on its residual.

The SNR at BER 1e-3 is interpolated as in `make accuracy`. The run fails when an inner beam with the canceller does not cross 1e-3 in either receiver, or when the crossings are more than 0.3 dB apart. The other rows are reported only.

| variable | default | meaning |
|---|---|---|
| `XTALK_SNR` | 15 to 21 | SNR points in dB |
| `XTALK_RTL_BITS` | 200000 | counted bits required per point and receiver |
| `XTALK_JOBS` | 3 | points run in parallel, also the Verilator build jobs |

The report is written to `build/xtalk-rtl/xtalk-rtl.txt`, and each point's result is stored in `build/xtalk-rtl/points` beside the files of its RTL runs. `xtalk_rtl.py --reuse` prints the report from the stored results and runs only the missing points. `--lock` replaces fields of the crosstalk settings and `--registers` replaces whole timing registers.

### Results

Measured with `make xtalk-rtl XTALK_JOBS=4` on the default case at 4x with the crosstalk settings of the timing unit (`LOCK_SETTINGS` of `xtalk.py`: thresholds 160, ceiling 127, off-grid threshold 144, `fd_win_shift` 7, `TRACK` shifts 6 and 14), skew fields of -round(s). Every point counted 205,952 to 206,336 bits in each receiver. An RTL run of four beams took 2.8 to 4.7 minutes and a floating-point point 0.8 to 2.8 minutes on the shared machine, 38 minutes in all. BER of the inner beams, RTL against floating point:

| SNR (dB) | beam 1 on | beam 1 off | beam 2 on | beam 2 off |
|---|---|---|---|---|
| 15 | 3.09e-3 / 4.27e-2 | 2.10e-2 / 5.87e-2 | 3.51e-3 / 1.85e-3 | 2.15e-2 / 1.98e-2 |
| 16 | 1.16e-3 / 1.20e-3 | 1.68e-2 / 1.70e-2 | 8.89e-4 / 3.00e-3 | 1.66e-2 / 1.93e-2 |
| 17 | 4.32e-4 / 3.98e-4 | 1.48e-2 / 1.43e-2 | 3.35e-4 / 3.11e-4 | 1.40e-2 / 1.41e-2 |
| 18 | 1.99e-4 / 1.94e-4 | 1.30e-2 / 1.32e-2 | 1.55e-4 / 1.12e-4 | 1.25e-2 / 1.26e-2 |
| 19 | 2.01e-3 / 3.35e-4 | 1.30e-2 / 1.12e-2 | 5.34e-5 / 9.08e-4 | 1.14e-2 / 1.20e-2 |
| 20 | 3.88e-5 / 5.34e-5 | 9.79e-3 / 9.91e-3 | 4.86e-6 / 9.71e-6 | 1.01e-2 / 9.67e-3 |
| 21 | 3.40e-5 / 3.40e-5 | 9.11e-3 / 8.93e-3 | 0 / 4.86e-6 | 9.14e-3 / 8.84e-3 |

| beam | canceller | RTL at 1e-3 | floating point at 1e-3 | gap |
|---|---|---|---|---|
| 1 | on | 16.15 dB | 16.16 dB | -0.02 dB |
| 2 | on | 15.91 dB | 16.48 dB | -0.57 dB |
| 0, 3 | on | not reached in 15 to 21 dB (1.64e-3 and 1.01e-3 at 21 dB) | not reached | |
| any | off | not reached (8.5e-3 to 2.1e-2 from 16 to 21 dB) | not reached | |

Beam 1 meets the 0.3 dB target. Beam 2 misses it in the RTL's favour, because the floating-point loop slipped 18 times at 16 dB while the RTL did not. Where neither receiver slips the points agree within 0.07 dB (beam 1 at 16, 17, 18 and 21 dB, beam 2 at 17 dB) and 0.32 dB (beam 2 at 18 dB). Single slips make the outliers: beam 1 at 19 dB (one RTL slip, +3.14 dB) and beam 2 at 19 dB (12 floating-point slips). Against the channel without crosstalk (15.17 dB) the inner beams with the canceller lie +0.98 dB (beam 1) and +0.74 dB (beam 2) behind.

Over the 28 beam points with the canceller the RTL slipped 103 times and left `TRACK` 24 times (62 and 12 on beam 0, 4 and 2 on beam 1, 13 and 2 on beam 2, 24 and 8 on beam 3), and 92 times and 24 times without it. Most of them fall at 15 dB. The taps of beam 1 settled by bits 6,040 to 8,020 at 17, 18, 20 and 21 dB and those of beam 2 by bits 6,040 to 7,030 from 18 dB and 25,030 at 17 dB. Where a beam slipped during the run the rule reports the settling after the last slip (beam 1 at 15, 16 and 19 dB: bits 163,030, 90,040 and 88,000; beam 2 at 15 and 16 dB: 32,020 and 192,040).

### Inner beam at 18 dB in `make xtalk`

`make xtalk` gave the inner beam with the canceller a BER of 1.43e-3 at 18 dB, above the 5.7e-4 at 17 dB, with no slip and no exit from `TRACK` reported. The point was run again alone (beam 1 of `xtalk.py` at 18 dB, 210,000 bits, T = 5, `LOCK_SETTINGS`) through `float_rx.receive` and `float_rx.count_errors`, and it gave the same 292 errors in 203,776 counted bits. Of these, 269 fall in the first 700 counted bits (detected bits 6,000 to 6,700), and the other 23 are single errors spread over the rest of the run, a BER of 1.1e-4 there. The excess is therefore one burst at the start of the count.

The burst is the end of a long acquisition, not a tap excursion or a detector event (the floating-point receiver has no framer). The timing loop left `PULL_IN` at strobe 768 with its frequency 3.3 % off and stayed in `ACQUIRE` between 0.7 and 4.0 % off, slipping every 60 to 120 bits, 141 times in all against the bit grid of the track. Its frequency came within 0.1 % only at strobe 6,791, and it entered `TRACK` at strobe 7,188. The last 5 slips fall inside the count, at strobes 6,076 to 6,565. The residual crosstalk over the burst (7.2 dB) lies 0.1 dB above that of the 1,500 strobes before it and 0.7 dB above its level over the rest of the run, so the canceller follows the mistimed samples and does not diverge.

The report missed this for two reasons. `xtalk.py` starts counting at bit 6,000 or 2,000 bits after the first strobe in `ACQUIRE`, whichever is later, and neither waits for `TRACK`. The error count finds a slip only where a new alignment fits the next 256 bits, which a loop that slips every 100 bits never allows, so the 5 slips inside the count are scored as wrong bits and not as slips. No exit is reported because the loop had not yet been in `TRACK`. The point therefore measures the acquisition of this channel seed and not the canceller. This is listed in the known issues.
