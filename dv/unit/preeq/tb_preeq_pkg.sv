package tb_preeq_pkg;

  localparam int TAPS = 33;
  localparam int TAPS_4X = 17;
  localparam int LATENCY = 5;
  localparam int HISTORY = 32;
  localparam int OUT_MAX = 511;
  localparam int OUT_MIN = -512;

  typedef struct {
    longint cycle;
    bit valid;
    bit defect;
    bit mode8;
    int sample0;
    int sample1;
  } lanes_entry_t;

  typedef struct {
    longint first;
    int span;
    bit mode_change;
  } swap_entry_t;

  // cycle model of the pre-equalizer, written from its specification
  class preeq_ref;
    int bank[2][TAPS];
    bit sel;
    bit mode8;
    int cutoff;
    bit have_pending;
    longint request_cycle;
    longint swap_cycle;
    int history[HISTORY];
    lanes_entry_t pipe[$];
    swap_entry_t swaps[$];

    // event counts for the test minimums
    int swaps_done;
    int swaps_delayed;
    int mode_changes;
    int writes_ignored;
    int requests_ignored;
    int flush_while_pending;
    int write_with_request;
    int back_to_back;
    longint last_swap_cycle;
    int saturated_high;
    int saturated_low;

    function new();
      reset();
      swaps_done = 0;
      swaps_delayed = 0;
      mode_changes = 0;
      writes_ignored = 0;
      requests_ignored = 0;
      flush_while_pending = 0;
      write_with_request = 0;
      back_to_back = 0;
      saturated_high = 0;
      saturated_low = 0;
    endfunction

    function void reset();
      foreach (bank[b, k]) bank[b][k] = (k == 0) ? 256 : 0;
      sel = 0;
      mode8 = 0;
      cutoff = 8;
      have_pending = 0;
      last_swap_cycle = -10;
      request_cycle = 0;
      swap_cycle = 0;
      foreach (history[j]) history[j] = 0;
      pipe.delete();
      swaps.delete();
    endfunction

    function bit pending_at(longint t);
      return have_pending && (t > request_cycle) && (t <= swap_cycle);
    endfunction

    function int round_saturate(longint acc);
      longint r = (acc + 128) >>> 8;
      if (r > OUT_MAX) begin
        saturated_high++;
        return OUT_MAX;
      end
      if (r < OUT_MIN) begin
        saturated_low++;
        return OUT_MIN;
      end
      return int'(r);
    endfunction

    // inputs of cycle t, applied at the end of cycle t
    function void step(longint t, bit flush, int afe_latency, int settle_span, bit mode_req,
                       bit write, int write_index, int write_value, bit request, int request_cutoff,
                       int adc0, int adc1, bit defect);
      int window[TAPS + 1];
      longint acc0;
      longint acc1;
      lanes_entry_t entry;
      bit execute;
      bit changed;
      bit pending_now;

      // window, newest sample first
      window[0] = adc1;
      window[1] = adc0;
      for (int j = 2; j <= TAPS; j++) window[j] = history[j-2];

      acc0 = 0;
      acc1 = 0;
      if (mode8) begin
        for (int k = 0; k < TAPS; k++) acc0 += longint'(bank[sel][k]) * window[k];
      end else begin
        for (int k = 0; k < TAPS_4X; k++) begin
          acc0 += longint'(bank[sel][k]) * window[k+1];
          acc1 += longint'(bank[sel][k]) * window[k];
        end
      end

      entry.cycle   = t + LATENCY;
      entry.valid   = !flush;
      entry.defect  = !flush && defect;
      entry.mode8   = mode8;
      entry.sample0 = 0;
      entry.sample1 = 0;
      if (entry.valid) begin
        entry.sample0 = round_saturate(acc0);
        if (!mode8) entry.sample1 = round_saturate(acc1);
      end

      if (flush) begin
        foreach (pipe[i]) begin
          pipe[i].valid   = 0;
          pipe[i].defect  = 0;
          pipe[i].sample0 = 0;
          pipe[i].sample1 = 0;
        end
      end
      pipe.push_back(entry);

      // swap and shadow bank
      pending_now = pending_at(t);
      if (pending_now && flush) flush_while_pending++;
      execute = have_pending && (t == swap_cycle) && (t > request_cycle);

      if (write) begin
        if (pending_now) writes_ignored++;
        else if (write_index < TAPS) bank[!sel][write_index] = write_value;
      end

      if (request) begin
        if (pending_now) begin
          requests_ignored++;
        end else begin
          int delay = (request_cutoff != cutoff) ? afe_latency : 0;
          if (write && write_index < TAPS) write_with_request++;
          if (last_swap_cycle == t - 1) back_to_back++;
          cutoff = request_cutoff;
          request_cycle = t;
          swap_cycle = t + delay;
          have_pending = (delay != 0);
          if (delay == 0) execute = 1;
          else swaps_delayed++;
        end
      end

      changed = 0;
      if (execute) begin
        swap_entry_t swap;
        if (swap_cycle == t) have_pending = 0;
        sel = !sel;
        changed = (mode_req != mode8);
        mode8 = mode_req;
        swap.first = t + 1;
        swap.span = -1;
        swap.mode_change = changed;
        swaps.push_back(swap);
        swaps_done++;
        last_swap_cycle = t;
        if (changed) mode_changes++;
      end

      // history of earlier pairs
      if (flush || changed) begin
        foreach (history[j]) history[j] = 0;
      end else begin
        for (int j = HISTORY - 1; j >= 2; j--) history[j] = history[j-2];
        history[0] = adc1;
        history[1] = adc0;
      end

      // settling span is taken four cycles after the first new slot
      foreach (swaps[i]) begin
        if (swaps[i].first + LATENCY - 1 == t) swaps[i].span = settle_span;
      end
      while (swaps.size() > 1 && swaps[1].first + LATENCY < t) void'(swaps.pop_front());
    endfunction

    function lanes_entry_t expected_lanes(longint t);
      lanes_entry_t idle;
      idle.cycle   = t;
      idle.valid   = 0;
      idle.defect  = 0;
      idle.mode8   = 0;
      idle.sample0 = 0;
      idle.sample1 = 0;
      while (pipe.size() > 0 && pipe[0].cycle < t) void'(pipe.pop_front());
      if (pipe.size() > 0 && pipe[0].cycle == t) return pipe.pop_front();
      return idle;
    endfunction

    function bit expected_settle(longint t);
      bit settle = 0;
      foreach (swaps[i]) begin
        if (swaps[i].first + LATENCY <= t) begin
          settle = (t <= swaps[i].first + LATENCY - 1 + swaps[i].span);
        end
      end
      return settle;
    endfunction

    function bit expected_mode_flush(longint t);
      foreach (swaps[i]) begin
        if (swaps[i].mode_change && swaps[i].first + LATENCY == t) return 1;
      end
      return 0;
    endfunction
  endclass

endpackage
