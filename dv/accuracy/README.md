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

Measured with `make accuracy ACCURACY_SNR="15 16 17 18" ACCURACY_JOBS=3` on the default case. Every point counted 205,824 or 205,952 bits for each receiver, and neither receiver slipped. The RTL stream opened at the mark of bit 754 in every run.

| SNR (dB) | 4x floating point | 4x RTL | 8x floating point | 8x RTL |
|---|---|---|---|---|
| 15 | 1.24e-3 | 1.25e-3 | 1.11e-3 | 1.20e-3 |
| 16 | 4.32e-4 | 4.42e-4 | 4.32e-4 | 4.08e-4 |
| 17 | 8.26e-5 | 1.12e-4 | 1.21e-4 | 1.36e-4 |
| 18 | 3.89e-5 | 4.37e-5 | 2.43e-5 | 1.94e-5 |

| OSR | BER | floating point | RTL | gap |
|---|---|---|---|---|
| 4x | 1e-3 | 15.21 dB | 15.22 dB | +0.01 dB |
| 8x | 1e-3 | 15.11 dB | 15.17 dB | +0.06 dB |
| 4x | 1e-4 | 16.88 dB | 17.12 dB | +0.23 dB |
| 8x | 1e-4 | 17.12 dB | 17.16 dB | +0.04 dB |

The RTL stays within 0.3 dB of the floating-point receiver at both ratios, so the target passes. The framer can find the first mark before the timing loop has locked, because the testbench enables the beam without the calibration sequencer, which would start the sync search at phase lock. At 8x and 15 dB the mark of bit 754 was found while the loop was still in pull-in, and the first frame of the stream was mostly wrong. That frame lies before the counted bits.
