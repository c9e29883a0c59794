module nrc_afe_model (
    input  logic            clk,
    input  logic            run,
    input  logic [7:0]      gain_code,
    input  logic [7:0]      offset_code,
    input  logic [3:0]      cutoff_code,
    output logic [1:0][7:0] adc
);

  localparam real Pi = 3.14159265358979;
  localparam real SampleRate = 1.2e9;

  // source settings, tests may change them before run rises
  string source;
  real amplitude;
  real sine_period;
  int unsigned osr;
  real amp_scale;
  real level_shift;
  int unsigned latency;
  int wave;
  longint unsigned lines;
  bit exhausted;

  // wave jumps for slips: recent lines kept for replay
  real history[$];
  real replay[$];
  int skip_lines;

  // prbs source state
  logic [30:0] lfsr;
  int unsigned repeat_count;
  int unsigned sample_in_bit;
  real nrz;
  real smooth[2];
  longint unsigned sample_count;
  byte prbs_bits[$];

  // analog state
  real filtered;
  logic [7:0] gain_pipe[64];
  logic [7:0] offset_pipe[64];
  logic [3:0] cutoff_pipe[64];

  initial begin
    string path;
    source      = nrc_tb_pkg::plusarg_string("afe_src", "prbs");
    amplitude   = nrc_tb_pkg::plusarg_real("afe_amp", 48.0);
    sine_period = nrc_tb_pkg::plusarg_real("afe_sine_period", 24.0);
    osr         = nrc_tb_pkg::plusarg_int("afe_osr", 4);
    latency     = nrc_tb_pkg::plusarg_int("afe_latency", 4);
    if (latency < 1 || latency > 64) $fatal(1, "afe: latency %0d outside 1..64", latency);
    amp_scale   = 1.0;
    level_shift = 0.0;
    wave        = 0;
    lines       = 0;
    skip_lines  = 0;
    exhausted   = 0;
    if ($value$plusargs("wave=%s", path)) open_wave(path);
    restart();
    adc = '0;
    for (int i = 0; i < 64; i++) begin
      gain_pipe[i]   = 8'd128;
      offset_pipe[i] = 8'd0;
      cutoff_pipe[i] = 4'd8;
    end
  end

  // positive skips wave lines ahead, negative replays the latest lines again
  function automatic void jump(int count);
    if (count > 0) skip_lines = count;
    else
      for (int i = history.size() + 2 * count; i < history.size(); i++)
      replay.push_back(history[i]);
  endfunction

  function automatic bit read_line(output real first, output real second);
    if (replay.size() >= 2) begin
      first  = replay.pop_front();
      second = replay.pop_front();
      return 1;
    end
    while (skip_lines > 0) begin
      if ($fscanf(wave, "%f %f", first, second) != 2) return 0;
      skip_lines--;
    end
    if ($fscanf(wave, "%f %f", first, second) != 2) return 0;
    history.push_back(first);
    history.push_back(second);
    while (history.size() > 256) void'(history.pop_front());
    return 1;
  endfunction

  function automatic void open_wave(string path);
    if (wave != 0) $fclose(wave);
    exhausted = 0;
    lines = 0;
    history.delete();
    replay.delete();
    skip_lines = 0;
    wave = $fopen(path, "r");
    if (wave == 0) $fatal(1, "afe: cannot read wave file %s", path);
    source = "wave";
  endfunction

  // back to the start of the internal source
  function automatic void restart();
    lfsr = 31'h1234567;
    repeat_count = 0;
    sample_in_bit = 0;
    nrz = -1.0;
    smooth[0] = 0.0;
    smooth[1] = 0.0;
    sample_count = 0;
    filtered = 0.0;
    prbs_bits.delete();
  endfunction

  function automatic real gain_linear(logic [7:0] code);
    real db = (real'(code) - 128.0) * 26.0 / 256.0;
    return 10.0 ** (db / 20.0);
  endfunction

  // one-pole low-pass, corner 75 MHz * 2^(code/4): code 0 is 75 MHz, code 8 is 300 MHz
  // (the 4x bit rate) and code 15 is about 1 GHz
  function automatic real pole_weight(logic [3:0] code);
    real corner = 75.0e6 * 2.0 ** (real'(code) / 4.0);
    return 1.0 - $exp(-2.0 * Pi * corner / SampleRate);
  endfunction

  function automatic logic [7:0] quantize(real value);
    real rounded = value >= 0.0 ? value + 0.5 : value - 0.5;
    if (rounded >= 127.0) return 8'sd127;
    if (rounded <= -128.0) return 8'h80;
    return 8'(int'($rtoi(rounded)));
  endfunction

  // run-length-limited prbs: each lfsr bit lasts three channel bits
  function automatic real prbs_sample();
    real smoothing = 1.0 - $exp(-2.0 * Pi / (real'(osr) * 1.5));
    if (sample_in_bit == 0) begin
      if (repeat_count == 0) begin
        lfsr = {lfsr[29:0], lfsr[30] ^ lfsr[27]};
        repeat_count = 3;
      end
      repeat_count--;
      nrz = lfsr[0] ? 1.0 : -1.0;
      prbs_bits.push_back(byte'(lfsr[0]));
    end
    sample_in_bit = (sample_in_bit + 1) % osr;
    smooth[0] += smoothing * (nrz - smooth[0]);
    smooth[1] += smoothing * (smooth[0] - smooth[1]);
    return smooth[1];
  endfunction

  function automatic real next_input();
    real value;
    case (source)
      "sine":  value = $sin(2.0 * Pi * real'(sample_count) / sine_period);
      "prbs":  value = prbs_sample();
      default: value = 0.0;
    endcase
    sample_count++;
    return amplitude * amp_scale * value + level_shift;
  endfunction

  always @(posedge clk) begin
    real input_pair[2];
    real gain;
    real weight;
    real offset;

    // code path of the afe
    for (int i = 63; i > 0; i--) begin
      gain_pipe[i]   <= gain_pipe[i-1];
      offset_pipe[i] <= offset_pipe[i-1];
      cutoff_pipe[i] <= cutoff_pipe[i-1];
    end
    gain_pipe[0]   <= gain_code;
    offset_pipe[0] <= offset_code;
    cutoff_pipe[0] <= cutoff_code;
    gain = gain_linear(gain_pipe[latency-1]);
    offset = 0.5 * real'($signed(offset_pipe[latency-1]));
    weight = pole_weight(cutoff_pipe[latency-1]);

    // signal path
    input_pair[0] = 0.0;
    input_pair[1] = 0.0;
    if (run) begin
      if (source == "wave") begin
        if (!exhausted) begin
          if (read_line(input_pair[0], input_pair[1])) lines++;
          else begin
            exhausted = 1;
            input_pair[0] = 0.0;
            input_pair[1] = 0.0;
          end
        end
        input_pair[0] = input_pair[0] * amp_scale + level_shift;
        input_pair[1] = input_pair[1] * amp_scale + level_shift;
      end else begin
        input_pair[0] = next_input();
        input_pair[1] = next_input();
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      filtered += weight * (gain * input_pair[lane] + offset - filtered);
      adc[lane] <= quantize(filtered);
    end
  end

endmodule
