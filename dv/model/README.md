# Python models

The models in this folder produce the stimulus of the top-level testbench and the expected values it is checked against. The channel model writes the pre-AFE waveform, the floating-point receiver sets the accuracy bound, and the bit-true model replays the testbench traces and must reproduce every DAC code, defect flag and stream beat. Everything runs on Python 3.11 with NumPy and SciPy (`pip install numpy scipy pytest`).

## Channel model

`channel.py` draws run-length-limited NRZ data from the maxentropic run distribution between `min_run` and `max_run`, with the sync mark at the head of every frame of `frame_len` bits. The mark may hold runs longer than `max_run`, so the data cannot imitate it. The read-out step response is Gaussian (width `pw50_bits`) or the Braat-Hopkins response of a circular pupil (optical cutoff `cutoff_per_bit` times the bit rate). Transitions carry Gaussian jitter, the bit period carries the frequency offset, and the first bit starts at a random phase unless `phase` is given.

Noise is white. Its level is set by `snr_db`, which is the long-run amplitude over the noise rms in a band of half the bit rate, so the same SNR gives the same in-band noise at 4x and 8x. Defects multiply the data signal and can add a centre shift.

| defect | fields | effect |
|---|---|---|
| `dropout` | `start`, `length` (bits), `depth`, `onset` | amplitude falls to `depth` with a raised-cosine edge of `onset` bits |
| `fade` | as dropout, plus `centre` (LSB) | slower off-track fade with a centre shift |
| `drift` | `start`, `length`, `gain_db`, `centre` | linear change over the span that then stays |

`damaged_syncs` lists frame indices (0 is the first mark) whose mark is written inverted, so that no window position can match it and the framer must replace it by the flywheel.

With `test_pattern` set, every frame carries the quality monitor's test pattern after its mark: the PRBS7 of x^7 + x^6 + 1 from the seed 0x7E, each generator bit repeated `min_run` times (2 or 3) and restarted at every mark. The lead-in before the first mark keeps its run-length-limited data. `pattern_flips` lists `[frame, bit, length]` spans of channel bits to invert, with `bit` counted from the first bit of that frame's mark, so that errors can be planted at known places. A flip of a whole repeat group keeps every run legal.

Timing events move the read-back in time, as a disc defect or a head knock would. `phase_jumps` lists `{"bit", "fraction"}` entries, each of which delays every later bit by that fraction of the bit period there (negative for earlier, magnitude below one). `rate_steps` lists `{"bit", "offset"}` entries, each of which sets the bit-rate offset of every later bit to `offset`, with no jump at the step. Defect spans, marks and their core clocks follow the moved bits. An entry may carry `track`, and then it applies to that track of a head only. An entry without it applies to every track, and a rate step then keeps each track's entry of `track_rates`.

`random_dropouts` places `count` dropouts of `min_length` to `max_length` bits with gaps of `min_gap` to twice that. Every random draw comes from `seed`.

```
python3 dv/model/channel.py dv/tests/cases/pr3443_nominal.json --out build/<tag>/pr3443
```

The run writes these files beside the prefix.

| file | content |
|---|---|
| `.wave` | one line per core clock, lane 0 and lane 1 in ADC LSB at 0 dB gain |
| `.bits` | transmitted bits, one per line |
| `.sync` | frame index, first and last-plus-one bit of the mark, core clock of its first bit |
| `.defects` | type, first and last-plus-one bit, first and last core clock, depth |
| `.events` | per timing event: `jump` or `step`, its bit, its core clock, its time in samples, samples per bit after it, the jump in bits or the new offset |
| `.json` | parameters, samples per bit, time of bit 0, noise sigma, timing events |

## Floating-point receiver

`float_rx.py` is the receiver of the bit-true model in unrounded arithmetic, with the same loop structure and the register defaults as its gains. The channel's 8-bit ADC is kept, because it belongs to the channel and both receivers see it.

| stage | floating-point form |
|---|---|
| front end | peak and bottom trackers on each sample pair, gain loop on the envelope error in dB and offset loop on the centre, one update per loop period with the acquisition shifts until four updates in a row fall inside the lock window |
| pre-equalizer | Wiener fit to the target (17 taps at 4x, 33 at 8x decimating), unquantized |
| timing | NCO with the proportional correction added once to the remainder, crossing detector against the NCO grid, run-length frequency detector with the clean-window lock test and its own off-grid threshold, `ACQUIRE` and `TRACK` gains, and the lock counter with its entry threshold and its own exit threshold and ceiling in `TRACK`, and a coast value measured over spans of strobes |
| post-equalizer | 11-tap LMS with step 2^-20 and leakage 2^-20, error from decisions at depth 8 |
| detector | register-exchange Viterbi on the pruned memory-4 trellis with unclipped metrics and Hagenauer reliabilities over 28 positions |

Holds come from the defect spans of the channel case, widened by 16 bits on each side. The front end freezes in a hold, the timing loop coasts and the LMS stops.

Errors are counted against one alignment, found once after lock by searching 400 bits either way. The count runs in chunks of 128 bits. A chunk with more than 16 wrong bits triggers a search for a new alignment within 16 bits, and then within 2,048 bits for a framer realignment, that fits the following 256 bits with at most 16 wrong bits and under half the wrong bits of the old one. When one is found the slip is placed where the old and new alignments together give the fewest wrong bits over the chunk and the one before it, and the bits gained or lost are added as errors. A slip of either receiver therefore costs the errors it causes and no more, and never a whole block.

```
python3 dv/model/float_rx.py CASE --snr SNR [SNR ...] [--bits N] [--receiver PARAMS.json] [--out RESULT.json]
```

| option | meaning |
|---|---|
| `CASE` | channel parameter file, as for `channel.py` |
| `--snr` | one or more SNR points in dB, each run on a fresh channel with the case's seed |
| `--bits` | channel bits per point (default 200,000) |
| `--receiver` | JSON object of `ReceiverParams` fields that replace the defaults |
| `--out` | JSON list with one object per point: `snr_db`, `errors`, `bits`, `ber`, `slips`, `lock_strobe` |

Each point prints one line with the same fields. Counting starts at bit 6,000 or 2,000 bits after frequency lock, whichever is later. `ber_point(channel_params, receiver_params)` returns the same object to other scripts, and `count_errors(sent, detected, skip)` can be used alone on any pair of bit streams.

`preeq_bank.py` writes the pre-equalizer bank that `design_preeq` fits for a channel case, as 33 ten-bit codes in hex, one per line (17 taps and 16 zeros at 4x). The top-level tests that acquire at 20 dB load it before they enable the beam.

```
python3 dv/model/preeq_bank.py dv/tests/cases/top_acq20_8x_plus2.json --out build/<tag>/bank.txt --seed 1
```

## Crosstalk of adjacent tracks

A case with `tracks` set describes a head whose beams 0 to `tracks` - 1 read adjacent tracks. Beam b reads track b, and tracks b - 1 and b + 1 leak into it, so the outer beams also see tracks -1 and `tracks`, which no beam reads. `synthesize_tracks` returns one case per beam. The own signal of beam b is exactly what `synthesize` produces for `track_params(params, b)`, which gives track b the seed `seed + 101 b` (the next seed after the last track for track -1) and the bit rate `freq_offset` plus its entry of `track_rates`. Every track therefore has its own data, sync positions and phase, and beam 0 of a head at the base rate equals the single-track case with the same seed. Without `tracks` the case is read as before.

| key | default | meaning |
|---|---|---|
| `tracks` | none | beams of the head, one track each |
| `track_rates` | all 0 | bit-rate difference of tracks -1 to `tracks`, as a fraction |
| `xtalk_db` | none | coupling of each neighbour in dB of the long-run amplitude, none for no crosstalk |
| `xtalk_skew` | 0 | `[left, right]` skew in bits of the reading beam, one pair for every beam or one per beam |
| `xtalk_width` | 1.0 | width of the crosstalk response over the read response (`pw50_bits` is multiplied, `cutoff_per_bit` divided) |
| `xtalk_sign` | 1.0 | factor of the crosstalk response, -1 for an inverted leak |

A neighbour reaches beam b through the read response of its own track at the changed width, times `xtalk_sign` and 10^(`xtalk_db`/20), with its own dropouts and fades but without its offset or noise. A positive skew of s bits means that beam b sees a place of the neighbouring track s of its own bit periods after the neighbour's beam reads it. The delay is fixed in time, so a rate difference between the tracks does not make it drift. Each case keeps the terms in `crosstalk` and the skews in `skews`, both keyed by the neighbouring track, and `clean` includes the terms.

The command line writes one file set per beam. A `{beam}` in `--out` stands for the beam index, and without it `_beam<b>` is appended to the prefix. The JSON file of each beam also holds `track` and, per neighbour, its track, skew and the rms of its term.

```
python3 dv/model/channel.py CASE --out 'build/<tag>/beam{beam}'
```

### Canceller of the floating-point receiver

`receive(case, params, neighbours)` takes the cases of the beams on the left and right track, with `None` for a track that no beam reads. Each neighbour's waveform passes its own front end and the pre-equalizer of the receiving beam, since the beams of a head load one bank, and is interpolated at the receiving beam's strobe instants. The canceller follows the post-equalizer and subtracts the windows of `xtc_taps` references, centred `xtc_skew` strobes (whole bits) earlier, plus the delay of the post-equalizer's centre tap. One error from the tentative decisions at depth 8 updates both filters, w -= `lms_mu` e x and c += `xtc_mu` e r, each with its leakage. The canceller taps freeze in a hold of the beam, while the neighbour's own defect hold covers the strobe, and whenever `xtc_subtract` is clear. The timing loop runs on the uncancelled signal, as in the design.

| field | default | meaning |
|---|---|---|
| `xtc_taps` | 5 | taps per neighbour |
| `xtc_mu` | 2^-21 | step of the canceller |
| `xtc_leak` | 2^-24 | leakage of the canceller |
| `xtc_skew` | (0, 0) | whole-bit skew of the left and right neighbour |
| `xtc_subtract` | true | subtraction and adaptation enabled |

When the beam's own case carries crosstalk, the result also holds `residual`, the crosstalk left at the detector input per strobe. It is the sum of the terms scaled by the beam's VGA gain, passed through its pre-equalizer, interpolation and post-equalizer, less the canceller output. `xtc_coef` holds the final taps of each present neighbour.

`xtalk.py` runs a head of four beams with each neighbour at -16 dB, skews within 8 bits, a crosstalk response 1.3 times wider than the read response and inverted, and rate differences up to 0.1 %. Every beam runs its own timing loop with the timing settings of the crosstalk channel (`LOCK_SETTINGS`, the values of section Lock under crosstalk of the timing unit document, replaced field by field with `--lock`). It reports the SNR at BER 1e-3 for an inner beam without crosstalk, with the canceller off and with it at each tap count of `--taps`, and for both outer beams with the canceller off and on. Each point gives its slips, its exits from `TRACK`, the residual power, the bit by which the canceller has settled, and the largest short average of the LMS error magnitude after bit 20,000 in the units of `reacq_level`. The run ends with the requirement figures, each marked met or missed, and exits with status 1 when one is missed. Settling is the end of the first window of 4,000 strobes after which no window, stepped by 1,000 strobes, holds a residual power more than 1 dB above the mean of the last half of the run. With `--oracle` every beam takes its strobe instants from a crosstalk-free copy of its own track, which separates the detector and the canceller from the timing loop. Such a run is a diagnostic, says so in its output and judges no requirement. `receive` takes such a copy as `timing`. `make xtalk` runs the study without it on `pr3443_nominal.json` at 15 to 21 dB with three processes.

```
python3 dv/model/xtalk.py dv/tests/cases/pr3443_nominal.json --snr 15 16 17 18 19 20 21 --bits 210000 --taps 5
```

`lock_study.py` runs the timing loop of the floating-point receiver alone on the inner beam of the same head, at each SNR of `--snr` and oversampling of `--osr`. `--settings` takes timing fields in register units, as `--lock` of `xtalk.py` does. For each point it reports the first entry to `TRACK`, the exits, and the slips, which it finds by placing every strobe on the bit grid of the track. `--losses` adds a half-bit jump of the track and a -1.5 % rate step at bit 22,000 and reports how long after the event the loop leaves `TRACK`. `--rates` first locks the loop on the crosstalk-free copy of the track up to bit 8,000 and then holds it in `ACQUIRE` or in `TRACK`. It then reports, for each threshold, the fraction of lock tests that pass on one error and on the sum of the newest 2, 4 and 8 errors. The same is reported for those errors with a steady phase drift added, and for the white noise of the noise test. Every run also puts the settings through that noise case. `--head B` runs beam B of the case's own head instead, at the case's oversampling and length, on each channel seed of `--seeds` (the case's seed by default). `--without T` leaves the crosstalk of track T out of that beam, for example the track outside the band beside an outer beam.

```
python3 dv/model/lock_study.py dv/tests/cases/pr3443_nominal.json --snr 15 16 17 19 21 --osr 4 8 --bits 60000 --rates --losses --settings '{"ph_lock_thr": 160, "ph_exit_thr": 160, "ph_exit_shift": 7, "fd_win_shift": 7, "fd_grid_thr": 144, "kp_trk_shift": 6, "ki_trk_shift": 14}'
```

## Bit-true model

`bittrue/` holds one module per unit, written from the unit specifications and the interface specification. Each can be run alone, and `bittrue/beam.py` chains them from the ADC input register to the stream.

| module | unit | level |
|---|---|---|
| `fe_ctrl.py` | front-end control | cycle |
| `preeq.py` | pre-equalizer | cycle |
| `timing.py` | NCO, interpolator and timing loop | cycle |
| `posteq.py` | adaptive post-equalizer | cycle |
| `xtc.py` | crosstalk canceller with its lane registers, strobe delay and reference interpolators | cycle |
| `detector.py` | Viterbi detector and soft-output unit | strobe, with cycle timing |
| `framer.py` | sync and framing | step, with cycle timing |
| `outbuf.py` | output buffer | cycle |
| `qmon.py` | quality monitor | cycle |
| `head_freq.py` | head frequency unit of a build of two to four beams | cycle |
| `calseq.py` | calibration sequencer | cycle |
| `regs.py` | register fields as the units see them | |
| `core.py` | every beam of a build with the shared sequencer, monitor and registers | cycle |

`beam.py` follows the connections of the beam datapath specification. A register write reaches its unit one cycle after the cycle in the regs trace, and a `PEQ_SHADOW` or `PEQ_SWAP` write is taken as the pre-equalizer's write or swap request in that cycle. The registers start from the reset values of the interface specification, so every beam is disabled in `CTRL` until the trace enables it. A row of the regs trace is `<cycle> <addr> <data>`, a whole-register write, or `<cycle> <addr> <data> <strobes>`, which writes only the strobed bytes. A partial `PEQ_SHADOW` write keeps the other bytes of the shadow coefficient, and a `PEQ_SWAP` write swaps only with byte 0 strobed and keeps the stored cutoff code without byte 1. Both top-level testbenches log the strobes. A write of `TARGET`, `SOVA`, `SYNC_PATTERN`, `SYNC_MASK`, `FRAME_CTRL` or `FRAME_LEN` while a built beam is enabled in `CTRL` is refused and changes nothing, as in the register bank. The trace holds only writes that the register bank accepted, so the model does not refuse writes to fields that the calibration sequencer owns. `afe_loop.idle_writes` places such settings between a `CTRL` write that keeps the beams disabled and one that enables them.

In a build of four beams every beam holds a canceller between the post-equalizer and the detector, as the canceller specification places it. The post-equalizer then pairs the canceller's error with its own stored samples, the detector counts its strobes on the canceller's ticks with a latency of 82, and the fade flag takes the canceller's error. `core.py` connects each beam's `neighbour_o`, loaded from the beam's lanes, run, phase lock and settling hold of the cycle before, to the canceller of the beam below and above it. The canceller registers of each beam window (`XTC_CTRL`, `XTC_SKEW`, `XTC_TAP[j][m]`) are decoded only in that build, a tap write is merged with the tap of its cycle under its strobes, and a write of `XTC_CTRL` is refused while the calibration sequencer is busy. The sequencer drives `subtract` and `adapt` of every beam to 0 while busy and sets both registers in the last busy cycle of a run that was not aborted. `Core.detect_latency` gives the value of `BUILD.detect_latency`. A build of one beam is unchanged.

The head frequency unit of a four-beam build sits in `core.py` after the beams. In each cycle every timing loop takes its `hf_i` from the unit's output register, and the unit then takes each loop's `hf_o` and the framer events, NCO strobe and active flag of the same cycle. The timing loops of that build keep the phasor sums of the shared pull-in (`PhasorSums` in `timing.py`), and a build of one beam has none. `HF_CTRL` and `HF_PULL` are decoded only in that build, are refused while the calibration sequencer is busy, and `HF_CTRL` gets `aid_en` at the end of the cycle in which a run starts. `Core.read` gives `HF_PULL`, `HF_CTRL`, `HF_STATUS`, `HF_FREQ`, `HF_SHARED` and each beam's `FREQ` and `FREQ_AVG` as they are in the cycle that executes the read, which `reg_reads.py` compares with the reads that a top-level test logs, inside the replay of `compare.py --reads`. `HeadFreq.events` counts the drops by cause, shots, provisional and first confirmations, beams that go alone and phasor results left out of a shot, for tests that judge their stimulus. `tests/test_head_freq_model.py` checks the shots and the angle of their sums, the starts, the provisional and confirmed H, the steps of H, the drops, the orders back and the events in one cycle against values worked out from the unit document, with expected angles from numpy. `tests/test_phasor_sums.py` checks the member sums against a floating-point computation of the phasors, block sums and products.

`xtc_taps.py` replays the traces of a four-beam run and compares every canceller tap read that the testbench logged (`<cycle> <beam> <neighbour> <tap> <hex value>`, with the cycle that executed the read) with the model's tap of that cycle. Its exit status follows `compare.py`, and a log without a read fails.

`timing_trace.py` replays the traces of a top-level run folder through the core and logs the timing loop of each beam of `--beams`: every change of the loop state with the frequency error of that moment, every slip against the bit grid of the beam's track, and for each window of `--window` bits (500) the rms phase error of the used crossings and the fraction inside the threshold of their state. The bit grid comes from the channel's `beam<b>.json` in the run folder, and a strobe is placed on it from the first ADC row that carries the waveform, so bit positions are good to a few bits of AFE and pre-equalizer delay. `--settings` takes timing fields in register units and replaces them in every `TIM_GAIN`, `TIM_LOCK` and `TIM_TRACK` write of the regs trace. The gain, offset and timing loops do not depend on the canceller or on any later unit, so the timing loop of such a replay is the one the RTL would have run with those settings on the same ADC samples. Every beam of the build that has an adc trace in the run folder is replayed, whichever beams are logged, because a silent beam would change the canceller of its neighbours and, in an aided four-beam build, the shared pull-in and H that every beam is loaded from.

```
python3 dv/model/timing_trace.py build/test/top4/runs/xtc_converge --beams 0,1,2,3 --settings '{"ki_acq_shift": 10}'
```

`replay.py` runs one beam (`--beam`, default 0) of a build of `--beams` beams (default 1) over a regs trace and an adc trace and writes the expected DAC codes per cycle, the accepted beats the interpolator strobes and the post-equalized samples at the detector input (`.strobes` and `.eq`, both `<cycle> <sample> <defect>`) for debugging. `compare.py` takes the same traces and the beat trace of the testbench. For the DAC codes and the defect flag it prints the first differing cycle with the signal, the expected and the seen value, then the first mismatch and the number of differing cycles of each signal. For the stream it prints the first differing beat with the cycle in which the model accepted it, the first differing field (bit, LLR, erasure, `tuser` bit or `tlast`) and both beats in full.

The exit status is 0 when everything agrees, 1 on a mismatch or when the model produced no beat, and 2 when the replay cannot run. A missing or unreadable trace, a line with the wrong number of fields, a gap in the cycles of the adc trace (a reset in mid-run cannot be replayed), a `tready` file that does not cover every adc cycle, a beat index out of sequence and a register write before the first cycle out of reset all end the run with `COMPARE FAILED: cannot run` and the reason. Writes after the last adc row are reported and not replayed.

The first two rows of the adc trace are taken as reset cycles (`--reset-rows`), because the core leaves reset on the second edge after `rst_ni` rises and the testbench writes a row from the first edge that sees it high. The trace formats carry no `tready`, so an overflow case needs the optional `--ready` file of `<cycle> <tready>` lines, matched to the adc rows by cycle.

```
python3 dv/model/compare.py --regs build/<tag>/regs.trace --adc build/<tag>/adc.trace --beats build/<tag>/beats.trace
```

`core.py` runs every beam of a build from the one regs trace, each with its own register window, together with the calibration sequencer and the quality monitor, which have their registers (`CAL_*`, `QM_CTRL`, `QM_HIST_SEL` and the preset table) in the core. In every cycle the beams take the sequencer's effective beam enables, loop enables, shadow writes and swap requests, which equal the register values while it is idle. The sequencer then takes the lock indications, sync state and `swap_pending` of every beam and the monitor's status of the same cycle. The monitor taps every beam's phase detector error, post-equalized sample, framer beat and defect flag. A `CAL_CTRL` or `QM_CTRL` write gives its start or abort pulse in the next cycle, and a `CAL_CTRL` write while the sequencer is busy is taken for its abort bit only.

`compare.py --qmon FILE` also writes the quality monitor as it stands after the last cycle: one line of busy, done, invalid, jitter, bits, bit errors and error events, then a line of the 64 histogram bins. The top-level monitor tests compare their register reads with it.

`replay.py` and `compare.py` replay through the core. With `--beams 4`, `compare.py` compares every beam, or those named by `--beam`, and `{beam}` in the adc, beat and ready paths stands for the beam index. A beam that is not compared reads silence, which is exact only while the sequencer leaves that beam alone, so a run with calibration compares every beam. Each line of a beam starts with `beam <b>:`, and the exit status is the worst over the beams. A beam named by `--no-stream` is silent or has its framer off, and a beat from the model or at the DUT is then a mismatch, while any other beam without a beat fails as above.

```
python3 dv/model/compare.py --beams 4 --regs <run>/regs.trace --adc '<run>/adc{beam}.trace' --beats '<run>/beats{beam}.trace' --ready '<run>/ready{beam}.trace'
```

## Accuracy bound

`bound.py` runs one channel case through the floating-point receiver and through the bit-true beam behind a plain VGA and 8-bit ADC (`afe_loop.py`, no cutoff filter and no AFE delay), and reports the BER of both and the SNR at which each crosses 1e-3. Both streams are scored by the error count above. `--write ADDR=DATA` adds a register write before the run. It compares the two models alone, without the RTL. The accuracy run of the RTL (`make accuracy`) uses `float_rx.receive` and `float_rx.count_errors` in the same way on the samples of the top-level testbench.

```
python3 dv/model/bound.py dv/tests/cases/pr3443_nominal.json --snr 15 15.5 16 --bits 200000
```

| SNR (dB) | floating-point BER | bit-true BER |
|---|---|---|
| 15 | 1.18e-3 | 1.20e-3 |
| 15.5 | 7.4e-4 | 1.00e-3 |
| 16 | 4.18e-4 | 4.15e-4 |

Each point counts about 194,000 bits, and neither receiver slipped. The figures are for the register defaults of this branch (front-end tracking shifts 6 and 7). Interpolated in log BER, 1e-3 falls at 15.18 dB for the floating-point receiver and at 15.50 dB for the bit-true chain, a gap of 0.32 dB against the limit of 0.3 dB. The gap rests on the 15.5 dB point alone (143 against 196 errors), while the points at 15 and 16 dB agree within 2 %, so more bits or seeds are needed before it is read as a miss. With the earlier tracking shifts of 4 both receivers crossed near 15.75 dB, 0.05 dB apart.

An earlier form of the floating-point receiver crossed 1e-3 near 17.3 dB, above the bit-true chain, because its own timing loop slipped at 16 and 17 dB and every slip cost a whole block of 4,000 bits. Its proportional and integral gains were about 2.6 and 8 times the tracking gains of the timing loop, so its noise bandwidth was far wider. With only those two gains set to the tracking defaults the same receiver made no slip at 16 and 17 dB (BER 1.5e-3 and 5.4e-4).

## Dropout sweep

`drop_sweep.py` runs the bit-true front-end control behind the AFE of the top-level testbench (code latency `--latency`, default 4, the anti-alias low-pass at code 8 and the 8-bit ADC) on a channel with `--count` dropouts of `--length` bits, 1,200 bits apart from bit 3,000 on. Each run is the channel of the `drop_edge` tests of the same seed, start phase, depth, onset, offset and run distribution, and the defect flag is indexed by the wave line whose pair is on `adc_i`, as the testbench records it. For every dropout it reports the detection delay in cycles from t0 (the first line at full depth) as the `drop_edge` tests measure it, whether the flag rose at all, where the hold ended, and any hold that started after it. With `--level-step DB` it instead steps the signal alone by that many dB at bit 6,000 (4x) or 5,000 (8x), as `top_level_drop_model_20db.json` does, and lists each hold after the step with its source.

```
python3 dv/model/drop_sweep.py --modes 0 --snr 20 --onsets 0 --phases 0 0.25 0.5 0.75 --seeds 1 10 --count 8
python3 dv/model/drop_sweep.py --level-step -6 --snr 20 23 --seeds 1 30 --latency 16
```

## Self-checks

`make test` runs `dv/model/tests` with pytest. The channel checks measure the run lengths, the sync placement, the in-band SNR, the whiteness of the noise, the PW50 of the Gaussian response, the band limit of the Braat-Hopkins response, the frequency offset and the dropout depth. The test pattern is checked frame by frame against a generator of its own, written as the recurrence p[m] = p[m-7] ^ p[m-6], at both minimum runs, and every planted flip must be found where it was placed and nowhere else. The receiver checks require an error-free clean channel at 1.5% offset, a BER above 1e-3 at 13 dB that is ten times the one at 22 dB, and a coast through a 1,000-bit dropout at 1% offset without a slip. The error count is checked on a stream with one lost bit, which must cost one to three errors, and on one with 40 flipped bits. The unit checks use values worked by hand from the specification text. Among them, the reacquisition checks step the beam's reacquisition flag through the rows of its table and check the bits that the detector erases around an unreliable strobe. The closed-loop checks run the whole beam behind a plain VGA and ADC, and the compare checks inject one changed beat and one changed gain code into model-made traces and check that broken traces stop the replay. The four-beam compare checks run two beams of `nrc_rdc4` on channels of their own from one regs trace, and require that each beam's cutoff follows its own window and that one beam's beats fail against another. A closed-loop acquisition under the sequencer checks the flush and that the offset loop starts in the cycle after the gain step ends.

The crosstalk checks measure the coupling on the settled runs of each neighbour's marks, to within the unsettled tail of its response, and the skew by cross-correlation with the neighbour's own waveform to 0.05 bit. They also require that each beam's own signal equals its single-track case, with and without coupling. The canceller checks require the dc gains of the exact solution on a synthetic leak, so that a wrong update sign or skew direction fails, zero taps and unchanged decisions for a silent or held neighbour and with subtraction off, and a residual at least 6 dB lower with the canceller on a three-beam head.

Three closed-loop checks take more than ten seconds each (`test_8x_after_mode_swap`, `test_dropout_recovery_without_slip` and `test_timing_locks_within_the_acquisition_budget`). They carry the `long` marker and are deselected unless pytest gets `--long`, so that the CI run stays near one minute.

```
python3 -m pytest dv/model/tests --long
```

Checks that fail on the current specification stay in the suite and are listed with their reasons in `dv/known_failures.txt`.
