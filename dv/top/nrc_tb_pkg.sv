package nrc_tb_pkg;

  // register map from the software header
  import "DPI-C" function int nrc_reg_offset(
    input string name,
    input int index
  );
  import "DPI-C" function int nrc_reg_beam_base(input int beam);

  typedef enum int {
    ACC_RW,
    ACC_RO,
    ACC_W1C,
    ACC_WO
  } access_e;

  typedef enum int {
    APB_OKAY,
    APB_SLVERR,
    APB_ABANDONED,
    APB_TIMEOUT
  } apb_status_e;

  typedef struct {
    string           name;
    int              index;
    bit              beam;
    logic [31:0]     reset;
    logic [31:0]     writable;
    access_e access;
    bit              status;
  } reg_desc_t;

  typedef struct {
    longint unsigned cycle;
    logic [127:0]    data;
    logic [4:0]      user;
    logic            last;
  } beat_rec_t;

  function automatic int unsigned reg_addr(string name, int index = 0, int beam = -1);
    int offset = nrc_reg_offset(name, index);
    if (offset < 0) $fatal(1, "register %s[%0d] is not in the software header", name, index);
    if (beam >= 0) return nrc_reg_beam_base(beam) + offset;
    return offset;
  endfunction

  function automatic int unsigned plusarg_int(string name, int unsigned fallback);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function automatic real plusarg_real(string name, real fallback);
    real value;
    if ($value$plusargs({name, "=%f"}, value)) return value;
    return fallback;
  endfunction

  function automatic string plusarg_string(string name, string fallback);
    string value;
    if ($value$plusargs({name, "=%s"}, value)) return value;
    return fallback;
  endfunction


  // reset values of nrc_rdc1, taken from the unit specification where it refines the interface
  localparam logic [31:0] IdValue = 32'h4E52_4443;
  localparam int unsigned DetectLatency = 64;
  localparam int unsigned FramerDelay = 47;

  function automatic void add_reg(ref reg_desc_t entries[$], input string name, input int index,
                                  input bit beam, input logic [31:0] reset,
                                  input logic [31:0] writable, input access_e access,
                                  input bit status = 0);
    reg_desc_t entry;
    entry.name     = name;
    entry.index    = index;
    entry.beam     = beam;
    entry.reset    = reset;
    entry.writable = writable;
    entry.access   = access;
    entry.status   = status;
    entries.push_back(entry);
  endfunction

  // status entries give the bits that are defined, the others must read 0
  function automatic void register_table(ref reg_desc_t entries[$]);
    entries.delete();
    add_reg(entries, "ID", 0, 0, IdValue, '0, ACC_RO);
    add_reg(entries, "BUILD", 0, 0, {8'h00, 8'(FramerDelay), 8'(DetectLatency), 8'h01}, '0, ACC_RO);
    add_reg(entries, "CTRL", 0, 0, 32'h0, 32'h0000_0101, ACC_RW);
    add_reg(entries, "IRQ_STATUS", 0, 0, 32'h0, '0, ACC_RO);
    add_reg(entries, "FE_CTRL", 0, 0, 32'h1860_8223, 32'hFFFF_FF73, ACC_RW);
    add_reg(entries, "FE_GAIN", 0, 0, 32'h0000_7262, 32'h0000_FFFF, ACC_RW);
    add_reg(entries, "FE_DROPOUT", 0, 0, 32'h0000_1C2B, 32'h0000_7FFF, ACC_RW);
    add_reg(entries, "FE_OFFTRACK", 0, 0, 32'h2030_04A0, 32'hFFFF_0FFF, ACC_RW);
    add_reg(entries, "FE_DEFECT", 0, 0, 32'h0020_082F, 32'h00FF_0FFF, ACC_RW);
    add_reg(entries, "FE_QUIET", 0, 0, 32'h0000_5040, 32'h0000_FFFF, ACC_RW);
    add_reg(entries, "TIM_CTRL", 0, 0, 32'h0004_0003, 32'h00FF_FF03, ACC_RW);
    add_reg(entries, "TIM_GAIN", 0, 0, 32'h0C09_0502, 32'h1F1F_1F1F, ACC_RW);
    add_reg(entries, "TIM_LOCK", 0, 0, 32'h0D80_8006, 32'h0FFF_FF0F, ACC_RW);
    add_reg(entries, "TIM_TRACK", 0, 0, 32'h0080_0580, 32'h3FFF_1FFF, ACC_RW);
    add_reg(entries, "PEQ_CFG", 0, 0, 32'h0080_0018, 32'h03FF_003F, ACC_RW);
    add_reg(entries, "TARGET", 0, 0, 32'h0002_0043, 32'h0003_0FFF, ACC_RW);
    add_reg(entries, "LMS", 0, 0, 32'h0014_0401, 32'h001F_1F01, ACC_RW);
    add_reg(entries, "SOVA", 0, 0, 32'h1C08_10A2, 32'h3F3F_3FFF, ACC_RW);
    for (int k = 0; k < 11; k++)
    add_reg(entries, "POSTEQ_INIT", k, 0, k == 5 ? 32'h4000 : 32'h0, 32'h0000_FFFF, ACC_RW);
    add_reg(entries, "SYNC_PATTERN", 0, 0, 32'hFF1C_7C3C, 32'hFFFF_FFFF, ACC_RW);
    add_reg(entries, "SYNC_MASK", 0, 0, 32'hFFFF_FFFF, 32'hFFFF_FFFF, ACC_RW);
    add_reg(entries, "FRAME_CTRL", 0, 0, 32'h0443_2001, 32'h0F7F_3F01, ACC_RW);
    add_reg(entries, "FRAME_LEN", 0, 0, 32'h0000_0040, 32'h0000_00FF, ACC_RW);

    beam_register_table(entries);
  endfunction

  // the window of one beam, shared with the four-beam testbench
  function automatic void beam_register_table(ref reg_desc_t entries[$]);
    add_reg(entries, "STATUS", 0, 1, 32'h0, 32'h0000_73FF, ACC_RO, 1);
    add_reg(entries, "EVENT", 0, 1, 32'h0, 32'h0000_003F, ACC_W1C);
    add_reg(entries, "EVENT_EN", 0, 1, 32'h0, 32'h0000_003F, ACC_RW);
    add_reg(entries, "CODES", 0, 1, 32'h0, 32'h000F_FFFF, ACC_RO, 1);
    add_reg(entries, "FE_INIT", 0, 1, 32'h0000_0080, 32'h0000_FFFF, ACC_RW);
    add_reg(entries, "PEQ_SWAP", 0, 1, 32'h0000_0800, 32'h0000_0F00, ACC_RW);
    add_reg(entries, "FREQ", 0, 1, 32'h0, 32'h000F_FFFF, ACC_RO, 1);
    add_reg(entries, "FREQ_AVG", 0, 1, 32'h0, 32'h000F_FFFF, ACC_RO, 1);
    add_reg(entries, "CNT_SYNC_FOUND", 0, 1, 32'h0, '0, ACC_RO);
    add_reg(entries, "CNT_SYNC_MISSED", 0, 1, 32'h0, '0, ACC_RO);
    add_reg(entries, "CNT_SLIPS", 0, 1, 32'h0, '0, ACC_RO);
    add_reg(entries, "CNT_DROPPED_BITS", 0, 1, 32'h0, '0, ACC_RO);
    add_reg(entries, "CNT_LOST_BEATS", 0, 1, 32'h0, '0, ACC_RO);
    add_reg(entries, "CNT_DEFECTS", 0, 1, 32'h0, '0, ACC_RO);
    add_reg(entries, "CNT_CLEAR", 0, 1, 32'h0, '0, ACC_WO);
    add_reg(entries, "OUTBUF_LEVEL", 0, 1, 32'h0, '0, ACC_RO);
    for (int k = 0; k < 33; k++)
    add_reg(entries, "PEQ_SHADOW", k, 1, k == 0 ? 32'h100 : 32'h0, 32'h0000_03FF, ACC_RW);
    for (int k = 0; k < 33; k++)
    add_reg(entries, "PEQ_ACTIVE", k, 1, k == 0 ? 32'h100 : 32'h0, '0, ACC_RO);
    for (int k = 0; k < 11; k++)
    add_reg(entries, "POSTEQ_COEF", k, 1, 32'h0, 32'h0000_FFFF, ACC_RO, 1);
  endfunction

  class nrc_apb_driver;
    virtual nrc_apb_if vif;
    int unsigned access_limit;
    int unsigned transfers;

    // The bus is set idle at once as well, because a clocking block drive lands only at the
    // first pclk edge, where the slave already samples random psel and penable.
    function new(virtual nrc_apb_if vif);
      this.vif = vif;
      access_limit = plusarg_int("apb_limit", 4000);
      vif.psel = 1'b0;
      vif.penable = 1'b0;
    endfunction

    task automatic idle();
      vif.cb.psel    <= 1'b0;
      vif.cb.penable <= 1'b0;
      vif.cb.pwrite  <= 1'b0;
      vif.cb.paddr   <= 16'($urandom);
      vif.cb.pwdata  <= $urandom;
      vif.cb.pstrb   <= 4'($urandom);
      vif.cb.pprot   <= 3'($urandom);
    endtask

    // setup phase is driven right after the next pclk edge
    task automatic transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata,
                            output apb_status_e status);
      int unsigned cycles = 0;
      @(vif.cb);
      vif.cb.psel    <= 1'b1;
      vif.cb.penable <= 1'b0;
      vif.cb.pwrite  <= write;
      vif.cb.paddr   <= addr;
      vif.cb.pwdata  <= write ? wdata : $urandom;
      vif.cb.pstrb   <= write ? strb : 4'b0000;
      vif.cb.pprot   <= 3'b000;
      @(vif.cb);
      vif.cb.penable <= 1'b1;
      rdata = 'x;
      forever begin
        @(vif.cb);
        cycles++;
        if (!vif.presetn) begin
          status = APB_ABANDONED;
          break;
        end
        if (vif.cb.pready === 1'b1) begin
          rdata  = vif.cb.prdata;
          status = vif.cb.pslverr === 1'b1 ? APB_SLVERR : APB_OKAY;
          if ($isunknown(vif.cb.pslverr)) $error("apb: pslverr unknown at %h", addr);
          if (!write && status == APB_OKAY && $isunknown(rdata))
            $error("apb: read data unknown at %h", addr);
          break;
        end
        if (vif.cb.pready !== 1'b0) $error("apb: pready unknown at %h", addr);
        if (cycles >= access_limit) begin
          status = APB_TIMEOUT;
          $error("apb: no pready within %0d pclk cycles at %h", access_limit, addr);
          break;
        end
      end
      transfers++;
      idle();
    endtask

    task automatic write(input logic [15:0] addr, input logic [31:0] data,
                         output apb_status_e status, input logic [3:0] strb = 4'hf);
      logic [31:0] unused;
      transfer(1'b1, addr, data, strb, unused, status);
    endtask

    task automatic read(input logic [15:0] addr, output logic [31:0] data,
                        output apb_status_e status);
      transfer(1'b0, addr, '0, '0, data, status);
    endtask

    task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
      apb_status_e status;
      write(addr, data, status);
      if (status != APB_OKAY)
        $error("apb: write %h to %h ended with %s", data, addr, status.name());
    endtask

    task automatic read_ok(input logic [15:0] addr, output logic [31:0] data);
      apb_status_e status;
      read(addr, data, status);
      if (status != APB_OKAY) $error("apb: read of %h ended with %s", addr, status.name());
    endtask
  endclass

  class nrc_axis_sink;
    virtual nrc_axis_if vif;
    int unsigned ready_percent;
    int unsigned stall_period;
    int unsigned stall_length;
    bit hold;
    longint unsigned cycle;
    beat_rec_t beats[$];
    int trace;
    int trace_base;
    local bit ready_q;
    local int unsigned stall_left;

    function new(virtual nrc_axis_if vif);
      this.vif      = vif;
      ready_percent = plusarg_int("bp_ready_pct", 100);
      stall_period  = plusarg_int("bp_stall_period", 0);
      stall_length  = plusarg_int("bp_stall_len", 0);
      trace         = 0;
    endfunction

    // beats in a trace are numbered from the beat at which it was opened
    function void open_trace(string path);
      trace_base = beats.size();
      trace = $fopen(path, "w");
      if (trace == 0) $fatal(1, "cannot write %s", path);
    endfunction

    function void close_trace();
      if (trace != 0) $fclose(trace);
      trace = 0;
    endfunction

    task automatic run();
      ready_q = 1'b0;
      vif.cb.tready <= 1'b0;
      forever begin
        @(vif.cb);
        cycle++;
        if (vif.rst_n && ready_q && vif.cb.tvalid === 1'b1) begin
          beat_rec_t beat;
          beat.cycle = cycle;
          beat.data  = vif.cb.tdata;
          beat.user  = vif.cb.tuser;
          beat.last  = vif.cb.tlast;
          if (trace != 0)
            $fdisplay(
                trace,
                "%0d %032h %02h %0d",
                beats.size() - trace_base,
                beat.data,
                beat.user,
                beat.last
            );
          beats.push_back(beat);
        end

        // next tready
        if (stall_left > 0) stall_left--;
        else if (stall_period > 0 && $urandom_range(stall_period - 1) == 0)
          stall_left = stall_length;
        ready_q = !hold && stall_left == 0 && $urandom_range(99) < ready_percent;
        vif.cb.tready <= ready_q;
      end
    endtask
  endclass

  // frame structure of the stream
  class nrc_stream_checker;
    int unsigned frame_beats;
    int unsigned packets;
    int unsigned full_frames;
    int unsigned truncated;
    int unsigned overflows;
    int unsigned slips;
    int unsigned unsynced;
    int unsigned failures;
    int first_beat_of[$];

    function new(int unsigned frame_beats);
      this.frame_beats = frame_beats;
    endfunction

    local function void fail(string text);
      failures++;
      if (failures <= 20) $display("ERROR: stream: %s", text);
    endfunction

    // the last packet may still be open when the test stops
    function void check(const ref beat_rec_t beats[$], input int first = 0);
      int unsigned length = 0;
      packets = 0;
      full_frames = 0;
      truncated = 0;
      overflows = 0;
      slips = 0;
      unsynced = 0;
      first_beat_of.delete();
      for (int i = first; i < beats.size(); i++) begin
        logic [4:0] user = beats[i].user;
        if (length == 0) begin
          packets++;
          first_beat_of.push_back(i);
          if (!user[0]) fail($sformatf("beat %0d opens a packet without frame start", i));
          if (user[4]) overflows++;
          if (user[1]) slips++;
          if (user[2]) unsynced++;
        end else begin
          if (user[0]) fail($sformatf("beat %0d has frame start inside a packet", i));
          if (user[4]) fail($sformatf("beat %0d has overflow inside a packet", i));
        end
        if (length > 0 && user[2:1] != beats[i-1].user[2:1])
          fail($sformatf("beat %0d changes the slip or unsynchronized flag inside a frame", i));
        for (int b = 0; b < 16; b++) begin
          logic signed [5:0] llr = beats[i].data[16+6*b+:6];
          if (beats[i].data[112+b] && llr != 0)
            fail($sformatf("beat %0d bit %0d is erased with LLR %0d", i, b, llr));
          if (llr == -32) fail($sformatf("beat %0d bit %0d has LLR -32", i, b));
          if (beats[i].data[b] ? llr > 0 : llr < 0)
            fail($sformatf("beat %0d bit %0d is %0d with LLR %0d", i, b, beats[i].data[b], llr));
        end
        length++;
        if (user[3] && !beats[i].last) fail($sformatf("beat %0d truncated without tlast", i));
        if (beats[i].last) begin
          if (user[3]) begin
            truncated++;
            if (length >= frame_beats)
              fail($sformatf("truncated packet ending at beat %0d has %0d beats", i, length));
          end else if (length != frame_beats) begin
            fail($sformatf(
                 "packet ending at beat %0d has %0d beats, expected %0d", i, length, frame_beats));
          end else begin
            full_frames++;
          end
          length = 0;
        end else if (length >= frame_beats) begin
          fail($sformatf("no tlast on beat %0d, the last of a %0d-beat frame", i, frame_beats));
          length = 0;
        end
      end
    endfunction
  endclass

  // bit error count against the transmitted bits, aligned per packet
  class nrc_ber_meter;
    byte tx[];
    longint unsigned compared;
    longint unsigned errors;
    longint unsigned erased;
    longint unsigned excluded;
    int unsigned frames_aligned;
    int unsigned frames_unaligned;
    longint frame_position[$];
    longint error_position[$];
    longint erased_position[$];
    int search_span;
    longint seam_position[$];
    int seam_skip[$];
    int seam_guard[$];

    function new();
      search_span = 256;
    endfunction

    function bit load(string path);
      int fd = $fopen(path, "r");
      int value;
      byte bits[$];
      if (fd == 0) return 0;
      while ($fscanf(fd, "%d", value) == 1) bits.push_back(byte'(value));
      $fclose(fd);
      tx = new[bits.size()];
      foreach (bits[i]) tx[i] = bits[i];
      return tx.size() > 0;
    endfunction

    function void set_bits(const ref byte bits[$]);
      tx = new[bits.size()];
      foreach (bits[i]) tx[i] = bits[i];
    endfunction

    // A test that skips (skip > 0) or replays (skip < 0) transmitted bits at tx position
    // `position` declares it here. Bits received after the seam are compared with the
    // transmitted bit `skip` further on, and the bits within `guard` of the seam are not
    // compared, because the received waveform mixes both sides there.
    function void add_seam(longint position, int skip, int guard);
      seam_position.push_back(position);
      seam_skip.push_back(skip);
      seam_guard.push_back(guard);
    endfunction

    // erased bits and bits past the end of the transmitted ones are not compared, and a window
    // with fewer than 48 compared bits never fits
    local function int mismatches(const ref byte rx[$], const ref bit rx_erased[$],
                                  input longint position, input int first, input int count,
                                  output int compared_bits);
      int result = 0;
      compared_bits = 0;
      for (int i = first; i < first + count; i++) begin
        if (position + i < 0) return count + 1;
        if (position + i >= tx.size()) break;
        if (!rx_erased[i]) begin
          compared_bits++;
          if (rx[i] != tx[position+i]) result++;
        end
      end
      if (compared_bits < 48) return count + 1;
      return result;
    endfunction

    // returns the best tx position of rx[0], or -1 when nothing fits; the window is the first
    // one of 96 bits that starts on a bit that is not erased and holds at least 48 such bits,
    // so a frame that a defect cuts is placed by the bits around it
    local function longint align(const ref byte rx[$], const ref bit rx_erased[$],
                                 input longint guess, input longint span);
      int first = 0;
      int kept = 0;
      int count;
      int best;
      int best_compared = 0;
      longint best_position = -1;
      longint low = guess - span;
      longint high = guess + span;
      for (int i = 0; i < 96 && i < rx.size(); i++) if (!rx_erased[i]) kept++;
      while (first < rx.size() && (rx_erased[first] || kept < 48)) begin
        if (!rx_erased[first]) kept--;
        if (first + 96 < rx.size() && !rx_erased[first+96]) kept++;
        first++;
      end
      count = rx.size() - first < 96 ? rx.size() - first : 96;
      best  = count + 1;
      if (low < 0) low = 0;
      if (high > tx.size() - 48 - first) high = tx.size() - 48 - first;
      for (longint p = low; p <= high; p++) begin
        int compared_here;
        int errors_here = mismatches(rx, rx_erased, p, first, count, compared_here);
        if (errors_here < best) begin
          best = errors_here;
          best_compared = compared_here;
          best_position = p;
          if (best == 0) break;
        end
      end
      if (best > best_compared / 8) return -1;
      return best_position;
    endfunction

    function void measure(const ref beat_rec_t beats[$], const ref int first_beat_of[$]);
      longint guess = -1;
      compared = 0;
      errors = 0;
      erased = 0;
      excluded = 0;
      frames_aligned = 0;
      frames_unaligned = 0;
      frame_position.delete();
      error_position.delete();
      erased_position.delete();
      for (int f = 0; f < first_beat_of.size(); f++) begin
        byte rx[$];
        bit rx_erased[$];
        longint position;
        longint skip = 0;
        int stop = f + 1 < first_beat_of.size() ? first_beat_of[f+1] : beats.size();
        for (int i = first_beat_of[f]; i < stop; i++) begin
          for (int b = 0; b < 16; b++) begin
            rx.push_back(byte'(beats[i].data[b]));
            rx_erased.push_back(beats[i].data[112+b]);
          end
        end
        // the guess moves on past a frame that cannot be placed, because the search around
        // a stale guess can fit a later frame onto an earlier frame with the same mark
        if (rx.size() < 32) begin
          frame_position.push_back(-1);
          if (guess >= 0) guess += rx.size();
          continue;
        end
        position = -1;
        if (guess >= 0) position = align(rx, rx_erased, guess, search_span);
        if (position < 0)
          position = align(rx, rx_erased, longint'(tx.size() / 2), longint'(tx.size()));
        frame_position.push_back(position);
        if (position < 0) begin
          frames_unaligned++;
          if (guess >= 0) guess += rx.size();
          continue;
        end
        frames_aligned++;
        foreach (rx[i]) begin
          longint nominal = position + i;
          bit near_seam = 0;
          foreach (seam_position[s]) begin
            if (nominal >= seam_position[s] - seam_guard[s] &&
                nominal < seam_position[s] + seam_guard[s])
              near_seam = 1;
            if (position < seam_position[s] && nominal >= seam_position[s]) skip = seam_skip[s];
          end
          if (nominal + skip >= tx.size()) break;
          if (near_seam) excluded++;
          else if (rx_erased[i]) begin
            erased++;
            erased_position.push_back(nominal + skip);
          end else begin
            compared++;
            if (rx[i] != tx[nominal+skip]) begin
              errors++;
              error_position.push_back(nominal + skip);
            end
          end
        end
        guess = position + rx.size() + skip;
      end
    endfunction

    function int errors_between(longint first, longint last);
      int count = 0;
      foreach (error_position[i])
      if (error_position[i] >= first && error_position[i] < last) count++;
      return count;
    endfunction

    function int erased_between(longint first, longint last);
      int count = 0;
      foreach (erased_position[i])
      if (erased_position[i] >= first && erased_position[i] < last) count++;
      return count;
    endfunction

    // transmitted range covered by aligned frames
    function bit covered(const ref int first_beat_of[$], input int beats, input longint first,
                         input longint last);
      foreach (frame_position[f]) begin
        int stop = f + 1 < first_beat_of.size() ? first_beat_of[f+1] : beats;
        longint span = 16 * (stop - first_beat_of[f]);
        if (frame_position[f] >= 0 && frame_position[f] <= first && frame_position[f] + span > first)
          first = frame_position[f] + span;
      end
      return first >= last;
    endfunction

    function real ber();
      return compared == 0 ? 1.0 : real'(errors) / real'(compared);
    endfunction
  endclass

endpackage
