module tb_apb;
  import nrc_pkg::*;

  localparam int unsigned NUM_BEAMS = 2;
  localparam int unsigned EVENT_BITS = 6;
  localparam int unsigned COUNTER_REGS = 6;
  localparam int unsigned DETECT_LATENCY_EXPECTED = 64;
  localparam int unsigned FRAMER_DELAY_EXPECTED = 47;

  // run settings
  int unsigned clk_ps = 1667;
  int unsigned pclk_ps = 10000;
  int unsigned seed = 1;
  string test_name = "rw_random";
  string base_name;
  int unsigned error_count = 0;

  logic clk_i = 1'b0;
  logic pclk_i = 1'b0;
  logic rst_ni = 1'b1;
  logic presetn_i = 1'b1;

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("clk_ps=%d", clk_ps));
    void'($value$plusargs("pclk_ps=%d", pclk_ps));
    void'($urandom(seed));
  end

  initial begin
    #1;
    forever #(clk_ps / 2) clk_i = ~clk_i;
  end

  // the bus clock starts at an odd phase against the core clock
  initial begin
    #(clk_ps / 3 + 7);
    forever #(pclk_ps / 2) pclk_i = ~pclk_i;
  end

  // dut: the core-side wiring of nrc_rdc_core without beams
  logic core_rst_n;
  logic bus_rst_n;

  nrc_rst_sync u_core_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(core_rst_n)
  );

  nrc_rst_sync u_bus_rst_sync (
      .clk_i (pclk_i),
      .rst_ni(presetn_i),
      .rst_no(bus_rst_n)
  );

  logic psel_i = 1'b0;
  logic penable_i = 1'b0;
  logic pwrite_i = 1'b0;
  logic [APB_ADDR_W-1:0] paddr_i = '0;
  logic [APB_DATA_W-1:0] pwdata_i = '0;
  logic [APB_STRB_W-1:0] pstrb_i = '0;
  logic [APB_DATA_W-1:0] prdata_o;
  logic pready_o;
  logic pslverr_o;
  logic irq_o;

  logic req;
  logic idle_req;
  logic req_write;
  logic [APB_ADDR_W-1:0] req_addr;
  logic [APB_DATA_W-1:0] req_wdata;
  logic [APB_STRB_W-1:0] req_strb;
  logic ack;
  logic epoch;
  logic core_in_reset;
  logic idle_ack;
  logic [APB_DATA_W-1:0] ack_rdata;
  logic ack_error;
  logic ack_reject;
  logic core_irq;

  nrc_apb_bridge u_bridge (
      .pclk_i    (pclk_i),
      .prst_ni   (bus_rst_n),
      .psel_i    (psel_i),
      .penable_i (penable_i),
      .pwrite_i  (pwrite_i),
      .paddr_i   (paddr_i),
      .pwdata_i  (pwdata_i),
      .pstrb_i   (pstrb_i),
      .prdata_o  (prdata_o),
      .pready_o  (pready_o),
      .pslverr_o (pslverr_o),
      .irq_o     (irq_o),
      .req_o     (req),
      .idle_req_o(idle_req),
      .write_o   (req_write),
      .addr_o    (req_addr),
      .wdata_o   (req_wdata),
      .strb_o    (req_strb),
      .ack_i     (ack),
      .epoch_i   (epoch),
      .in_reset_i(core_in_reset),
      .idle_ack_i(idle_ack),
      .rdata_i   (ack_rdata),
      .error_i   (ack_error),
      .reject_i  (ack_reject),
      .irq_i     (core_irq)
  );

  logic reg_access;
  logic reg_write;
  logic [APB_ADDR_W-1:0] reg_addr;
  logic [APB_DATA_W-1:0] reg_wdata;
  logic [APB_STRB_W-1:0] reg_strb;
  logic reg_done;
  logic [APB_DATA_W-1:0] reg_rdata;
  logic reg_error;

  nrc_apb_receiver u_receiver (
      .clk_i     (clk_i),
      .rst_ni    (core_rst_n),
      .req_i     (req),
      .idle_req_i(idle_req),
      .write_i   (req_write),
      .addr_i    (req_addr),
      .wdata_i   (req_wdata),
      .strb_i    (req_strb),
      .ack_o     (ack),
      .epoch_o   (epoch),
      .in_reset_o(core_in_reset),
      .idle_ack_o(idle_ack),
      .rdata_o   (ack_rdata),
      .error_o   (ack_error),
      .reject_o  (ack_reject),
      .access_o  (reg_access),
      .write_o   (reg_write),
      .addr_o    (reg_addr),
      .wdata_o   (reg_wdata),
      .strb_o    (reg_strb),
      .done_i    (reg_done),
      .rdata_i   (reg_rdata),
      .error_i   (reg_error)
  );

  osr_mode_e                                                         mode;
  logic                             [NUM_BEAMS-1:0]                  beam_enable;
  fe_cfg_t                                                           fe_cfg;
  peq_cfg_t                                                          peq_cfg;
  timing_cfg_t                                                       timing_cfg;
  lms_cfg_t                                                          lms_cfg;
  target_cfg_t                                                       target_cfg;
  sova_cfg_t                                                         sova_cfg;
  frame_cfg_t                                                        frame_cfg;
  fe_beam_cfg_t                     [NUM_BEAMS-1:0]                  fe_beam_cfg;
  peq_coef_write_t                  [NUM_BEAMS-1:0]                  peq_coef_write;
  peq_swap_t                        [NUM_BEAMS-1:0]                  peq_swap;
  fe_status_t                       [NUM_BEAMS-1:0]                  fe_status;
  peq_status_t                      [NUM_BEAMS-1:0]                  peq_status;
  timing_status_t                   [NUM_BEAMS-1:0]                  timing_status;
  frame_status_t                    [NUM_BEAMS-1:0]                  frame_status;
  outbuf_status_t                   [NUM_BEAMS-1:0]                  outbuf_status;
  peq_coef_t                        [NUM_BEAMS-1:0][   PEQ_TAPS-1:0] peq_shadow_coef;
  peq_coef_t                        [NUM_BEAMS-1:0][   PEQ_TAPS-1:0] peq_active_coef;
  posteq_coef_t                     [NUM_BEAMS-1:0][POSTEQ_TAPS-1:0] posteq_coef;
  xtc_cfg_t                         [NUM_BEAMS-1:0]                  xtc_cfg;
  xtc_tap_write_t                   [NUM_BEAMS-1:0]                  xtc_tap_write;
  nrc_shared_pkg::shared_settings_t                                  shared_settings;
  nrc_shared_pkg::shared_status_t                                    shared_status;
  bit                                                                model_cal_busy = 1'b0;

  // the shared units are not in this bench, only the sequencer's busy flag
  always_comb begin
    shared_status = '0;
    shared_status.cal_status.busy = model_cal_busy;
  end

  nrc_regbank #(
      .NUM_BEAMS(NUM_BEAMS)
  ) u_regbank (
      .clk_i            (clk_i),
      .rst_ni           (core_rst_n),
      .access_i         (reg_access),
      .write_i          (reg_write),
      .addr_i           (reg_addr),
      .wdata_i          (reg_wdata),
      .strb_i           (reg_strb),
      .done_o           (reg_done),
      .rdata_o          (reg_rdata),
      .error_o          (reg_error),
      .mode_o           (mode),
      .beam_enable_o    (beam_enable),
      .fe_cfg_o         (fe_cfg),
      .peq_cfg_o        (peq_cfg),
      .timing_cfg_o     (timing_cfg),
      .lms_cfg_o        (lms_cfg),
      .target_cfg_o     (target_cfg),
      .sova_cfg_o       (sova_cfg),
      .frame_cfg_o      (frame_cfg),
      .hf_cfg_o         (),
      .fe_beam_cfg_o    (fe_beam_cfg),
      .peq_coef_write_o (peq_coef_write),
      .peq_swap_o       (peq_swap),
      .xtc_cfg_o        (xtc_cfg),
      .xtc_tap_write_o  (xtc_tap_write),
      .xtc_set_i        (1'b0),
      .fe_status_i      (fe_status),
      .peq_status_i     (peq_status),
      .timing_status_i  (timing_status),
      .frame_status_i   (frame_status),
      .outbuf_status_i  (outbuf_status),
      .peq_shadow_coef_i(peq_shadow_coef),
      .peq_active_coef_i(peq_active_coef),
      .posteq_coef_i    (posteq_coef),
      .xtc_coef_i       ('0),
      .xtc_status_i     ('0),
      .shared_o         (shared_settings),
      .shared_i         (shared_status),
      .hf_status_i      ('0),
      .irq_o            (core_irq)
  );

  // register map model, typed from the interface specification

  typedef enum int {
    KIND_NONE,
    KIND_RO,
    KIND_RW,
    KIND_EVENT,
    KIND_SWAP,
    KIND_CLEAR,
    KIND_SHADOW,
    KIND_ACTION
  } kind_e;

  function automatic logic [31:0] field(input int lsb, input int width);
    return 32'(((64'd1 << width) - 1) << lsb);
  endfunction

  // global rw registers: reset value and writable bits
  function automatic bit global_rw(input logic [11:0] offset, output logic [31:0] reset_value,
                                   output logic [31:0] writable);
    reset_value = '0;
    writable = '0;
    case (offset)
      12'h008: begin
        writable = field(0, 1) | field(8, NUM_BEAMS);
      end
      12'h020: begin
        writable = field(0, 1) | field(1, 1) | field(4, 3) | field(8, 4) | field(12, 4) |
            field(16, 8) | field(24, 8);
        reset_value = 1 | (1 << 1) | (2 << 4) | (2 << 8) | (8 << 12) | (96 << 16) | (24 << 24);
      end
      12'h024: begin
        writable = field(0, 4) | field(4, 4) | field(8, 4) | field(12, 4);
        reset_value = 2 | (6 << 4) | (2 << 8) | (7 << 12);
      end
      12'h028: begin
        writable = field(0, 8) | field(8, 4) | field(12, 3);
        reset_value = 43 | (12 << 8) | (1 << 12);
      end
      12'h02C: begin
        writable = field(0, 8) | field(8, 4) | field(16, 8) | field(24, 8);
        reset_value = 160 | (4 << 8) | (48 << 16) | (32 << 24);
      end
      12'h030: begin
        writable = field(0, 4) | field(4, 4) | field(8, 4) | field(16, 8);
        reset_value = 15 | (2 << 4) | (8 << 8) | (32 << 16);
      end
      12'h034: begin
        writable = field(0, 8) | field(8, 8);
        reset_value = 64 | (80 << 8);
      end
      12'h040: begin
        writable = field(0, 1) | field(1, 1) | field(8, 8) | field(16, 8);
        reset_value = 1 | (1 << 1) | (0 << 8) | (4 << 16);
      end
      12'h044: begin
        writable = field(0, 5) | field(8, 5) | field(16, 5) | field(24, 5);
        reset_value = 2 | (5 << 8) | (9 << 16) | (12 << 24);
      end
      12'h048: begin
        writable = field(0, 4) | field(8, 8) | field(16, 8) | field(24, 4);
        reset_value = 6 | (128 << 8) | (128 << 16) | (13 << 24);
      end
      12'h050: begin
        writable = field(0, 6) | field(16, 10);
        reset_value = 24 | (128 << 16);
      end
      12'h054: begin
        writable = field(0, 1) | field(4, 4) | field(8, 8);
        reset_value = (6 << 4) | (32 << 8);
      end
      12'h060: begin
        writable = field(0, 4) | field(4, 4) | field(8, 4) | field(16, 1) | field(17, 1);
        reset_value = 3 | (4 << 4) | (0 << 8) | (0 << 16) | (1 << 17);
      end
      12'h064: begin
        writable = field(0, 1) | field(8, 5) | field(16, 5);
        reset_value = 1 | (4 << 8) | (20 << 16);
      end
      12'h068: begin
        writable = field(0, 4) | field(4, 4) | field(8, 6) | field(16, 6) | field(24, 6);
        reset_value = 2 | (10 << 4) | (16 << 8) | (8 << 16) | (28 << 24);
      end
      12'h0C0: begin
        writable = 32'hFFFF_FFFF;
        reset_value = 32'hFF1C_7C3C;
      end
      12'h0C4: begin
        writable = 32'hFFFF_FFFF;
        reset_value = 32'hFFFF_FFFF;
      end
      12'h0C8: begin
        writable = field(0, 1) | field(8, 6) | field(16, 4) | field(20, 3) | field(24, 4);
        reset_value = 1 | (32 << 8) | (3 << 16) | (4 << 20) | (4 << 24);
      end
      12'h0CC: begin
        writable = field(0, 8);
        reset_value = 64;
      end
      12'h100: begin
        writable = field(2, 1) | field(3, 1) | field(8, NUM_BEAMS);
        reset_value = 0;
      end
      12'h108: begin
        writable = 32'hFFFF_FFFF;
        reset_value = 32'h0080_00C0;
      end
      12'h10C: begin
        writable = 32'hFFFF_FFFF;
        reset_value = 32'h00B4_0140;
      end
      12'h110: begin
        writable = 32'hFFFF_FFFF;
        reset_value = 32'h4000_0884;
      end
      12'h114: begin
        writable = field(0, 16);
        reset_value = 32'h0000_0200;
      end
      12'h118: begin
        writable = field(0, 28);
        reset_value = 32'h0200_0001;
      end
      12'h140: begin
        writable = field(4, 3) | field(8, 4) | field(16, 1);
        reset_value = 32'h0000_0A00;
      end
      12'h14C: begin
        writable = field(0, 6);
        reset_value = 0;
      end
      default: begin
        if (offset >= 12'h080 && offset <= 12'h0A8) begin
          writable = field(0, 16);
          reset_value = (offset == 12'h094) ? 32'h4000 : 0;
        end else if (offset >= 12'h800 && offset[7:0] <= 8'h80) begin
          writable = field(0, 10);
          reset_value = (offset[7:0] == 8'h00) ? 32'h100 : 0;
        end else if (offset >= 12'h800 && offset[7:0] == 8'h90) begin
          writable = field(0, 4);
          reset_value = 8;
        end else begin
          return 1'b0;
        end
      end
    endcase
    return 1'b1;
  endfunction

  // model state
  logic [31:0] model_global[logic [11:0]];
  logic [EVENT_BITS-1:0] model_event[NUM_BEAMS];
  logic [EVENT_BITS-1:0] model_event_en[NUM_BEAMS];
  logic [15:0] model_fe_init[NUM_BEAMS];
  logic [3:0] model_swap_cutoff[NUM_BEAMS];
  logic [31:0] model_count[NUM_BEAMS][COUNTER_REGS];

  function automatic void model_reset();
    logic [31:0] reset_value;
    logic [31:0] writable;
    model_global.delete();
    for (int offset = 0; offset < 'h1000; offset += 4) begin
      if (global_rw(12'(offset), reset_value, writable)) model_global[12'(offset)] = reset_value;
    end
    for (int b = 0; b < NUM_BEAMS; b++) begin
      model_event[b] = '0;
      model_event_en[b] = '0;
      model_fe_init[b] = 16'h0080;
      model_swap_cutoff[b] = 4'd8;
      for (int i = 0; i < COUNTER_REGS; i++) model_count[b][i] = '0;
    end
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    logic [31:0] mask;
    for (int i = 0; i < 4; i++) mask[8*i+:8] = {8{strb[i]}};
    return mask;
  endfunction

  // pre-equalizer stand-in for readback, following the pre-equalizer bank and swap rules
  peq_coef_t bank_q[NUM_BEAMS][2][PEQ_TAPS];
  logic bank_pointer_q[NUM_BEAMS];
  int pending_q[NUM_BEAMS];
  logic [3:0] cutoff_q[NUM_BEAMS];
  osr_mode_e active_mode_q[NUM_BEAMS];

  for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_peq_view
    for (genvar k = 0; k < PEQ_TAPS; k++) begin : g_tap
      assign peq_shadow_coef[b][k] = bank_q[b][!bank_pointer_q[b]][k];
      assign peq_active_coef[b][k] = bank_q[b][bank_pointer_q[b]][k];
    end
    assign peq_status[b].bank = bank_pointer_q[b];
    assign peq_status[b].mode = active_mode_q[b];
    assign peq_status[b].swap_pending = pending_q[b] > 0;
    assign peq_status[b].cutoff = cutoff_q[b];
  end

  // outcome of one execution, computed from the state of its cycle
  typedef struct {
    logic [31:0] rdata;
    bit error;
    int kind;
    int beam;
    int index;
    logic [31:0] wdata;
    logic [3:0] strb;
    bit write;
  } execution_t;

  // fields owned by a running calibration sequencer
  function automatic bit cal_owned(input int window, input logic [11:0] offset, input int kind);
    if (window != 0) return (kind == KIND_SWAP) || (kind == KIND_SHADOW);
    if (offset >= 12'h800) return kind == KIND_RW;
    return offset inside {12'h008, 12'h020, 12'h040, 12'h064, 12'h108, 12'h10C, 12'h110, 12'h114,
                          12'h118, 12'h140};
  endfunction

  // no-signal levels, detector and framer settings, refused while a beam is enabled or the
  // sequencer runs
  function automatic bit held_setting(input int window, input logic [11:0] offset);
    return (window == 0) &&
        (offset inside {12'h034, 12'h060, 12'h068, 12'h0C0, 12'h0C4, 12'h0C8, 12'h0CC});
  endfunction

  function automatic execution_t model_execute(input bit write, input logic [15:0] addr,
                                               input logic [31:0] wdata, input logic [3:0] strb);
    execution_t result;
    logic [11:0] offset;
    int window;
    logic [31:0] reset_value;
    logic [31:0] writable;
    result.rdata = '0;
    result.error = 1'b0;
    result.kind = KIND_NONE;
    result.beam = -1;
    result.index = 0;
    result.wdata = wdata;
    result.strb = strb;
    result.write = write;
    offset = {addr[11:2], 2'b00};
    window = int'(addr[15:12]);

    if (window == 0) begin
      if (global_rw(offset, reset_value, writable)) begin
        result.kind  = KIND_RW;
        result.rdata = model_global[offset];
      end else if (offset == 12'h000) begin
        result.kind  = KIND_RO;
        result.rdata = 32'h4E52_4443;
      end else if (offset == 12'h004) begin
        result.kind  = KIND_RO;
        result.rdata = NUM_BEAMS | (DETECT_LATENCY_EXPECTED << 8) | (FRAMER_DELAY_EXPECTED << 16);
      end else if (offset == 12'h00C) begin
        result.kind = KIND_RO;
        for (int b = 0; b < NUM_BEAMS; b++) result.rdata[b] = |(model_event[b] & model_event_en[b]);
      end else if (offset == 12'h104) begin
        result.kind  = KIND_RO;
        result.rdata = 32'(model_cal_busy);
      end else if ((offset >= 12'h120 && offset <= 12'h13C) || offset == 12'h144 ||
                   offset == 12'h148 || (offset >= 12'h150 && offset <= 12'h15C)) begin
        result.kind = KIND_RO;
      end
      // while the sequencer runs a write of CAL_CTRL acts through its abort bit only
      if (write && model_cal_busy && offset == 12'h100) result.kind = KIND_ACTION;
    end else if (window <= NUM_BEAMS) begin
      int b;
      int index;
      b = window - 1;
      result.beam = b;
      index = int'(offset[7:2]);
      result.index = index;
      if (offset[11:8] == 4'h1 && index < PEQ_TAPS) begin
        result.kind  = KIND_SHADOW;
        result.rdata = 32'(bank_q[b][!bank_pointer_q[b]][index]);
      end else if (offset[11:8] == 4'h2 && index < PEQ_TAPS) begin
        result.kind  = KIND_RO;
        result.rdata = 32'(bank_q[b][bank_pointer_q[b]][index]);
      end else if (offset[11:8] == 4'h3 && index < POSTEQ_TAPS) begin
        result.kind  = KIND_RO;
        result.rdata = 32'(posteq_coef[b][index]);
      end else begin
        case (offset)
          12'h000: begin
            result.kind = KIND_RO;
            result.rdata = {
              17'd0,
              peq_status[b].swap_pending,
              peq_status[b].bank,
              peq_status[b].mode,
              2'd0,
              timing_status[b].coasting,
              fe_status[b].offtrack,
              fe_status[b].dropout,
              fe_status[b].defect,
              frame_status[b].state,
              timing_status[b].phase_lock,
              timing_status[b].freq_lock,
              fe_status[b].offset_lock,
              fe_status[b].gain_lock
            };
          end
          12'h004: begin
            result.kind  = KIND_EVENT;
            result.rdata = 32'(model_event[b]);
          end
          12'h008: begin
            result.kind  = KIND_RW;
            result.rdata = 32'(model_event_en[b]);
          end
          12'h00C: begin
            result.kind  = KIND_RO;
            result.rdata = {12'd0, cutoff_q[b], fe_status[b].offset_code, fe_status[b].gain_code};
          end
          12'h010: begin
            result.kind  = KIND_RW;
            result.rdata = 32'(model_fe_init[b]);
          end
          12'h014: begin
            result.kind  = KIND_SWAP;
            result.rdata = 32'(model_swap_cutoff[b]) << 8;
          end
          12'h018: begin
            result.kind  = KIND_RO;
            result.rdata = 32'(timing_status[b].freq);
          end
          12'h01C: begin
            result.kind  = KIND_RO;
            result.rdata = 32'(timing_status[b].freq_avg);
          end
          12'h020, 12'h024, 12'h028, 12'h02C, 12'h030, 12'h034: begin
            result.kind  = KIND_RO;
            result.rdata = model_count[b][int'(offset-12'h020)>>2];
          end
          12'h03C: result.kind = KIND_CLEAR;
          12'h040: begin
            result.kind  = KIND_RO;
            result.rdata = 32'(outbuf_status[b].level);
          end
          default: ;
        endcase
      end
    end

    if (result.kind == KIND_NONE) result.error = 1'b1;
    if (write && result.kind == KIND_RO) result.error = 1'b1;
    if (write && (result.kind == KIND_SWAP || result.kind == KIND_SHADOW) &&
        peq_status[result.beam].swap_pending) begin
      result.error = 1'b1;
    end
    if (write && model_cal_busy && cal_owned(window, offset, result.kind)) result.error = 1'b1;
    if (write && held_setting(
            window, offset
        ) && ((model_global[12'h008][8+:NUM_BEAMS] != '0) || model_cal_busy)) begin
      result.error = 1'b1;
    end
    if (result.error) result.rdata = '0;
    return result;
  endfunction

  // transactions

  class Txn;
    int id;
    bit write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [3:0] strb;
    int executions;
    realtime execution_time;
    execution_t expected;
    realtime access_time;
    realtime end_time;
    bit abandoned;
    logic [31:0] rdata;
    bit error;
    realtime request_time = -1;
  endclass

  Txn issued;
  Txn all_txns[$];
  int next_id = 0;

  // core reset history, times of rst_ni edges
  realtime core_reset_fall[$];
  realtime core_reset_rise[$];
  realtime bus_reset_fall[$];

  always @(negedge rst_ni) core_reset_fall.push_back($realtime);
  always @(posedge rst_ni) core_reset_rise.push_back($realtime);
  always @(negedge presetn_i) bus_reset_fall.push_back($realtime);

  // request attribution: the bus raises req only for the access on the bus
  Txn on_bus;

  always @(posedge req) begin
    if (on_bus == null) begin
      $error("request raised with no access on the bus");
      error_count++;
    end
    issued = on_bus;
    if (on_bus != null) on_bus.request_time = $realtime;
  end

  // statistics for the checks that a test saw what it aimed at
  int stat_ok = 0;
  int stat_error = 0;
  int stat_reset_error = 0;
  int stat_ok_across_reset = 0;
  int stat_abandoned = 0;
  int stat_abandoned_executed = 0;
  int stat_pending_error = 0;
  int stat_irq_rise = 0;
  int stat_irq_fall = 0;
  int stat_clear_collision = 0;
  int stat_w1c_collision = 0;
  realtime max_latency = 0;

  // core-side model, stand-ins and execution monitor

  bit expect_coef_write[NUM_BEAMS];
  peq_coef_write_t expected_coef_write[NUM_BEAMS];
  bit expect_swap[NUM_BEAMS];
  logic [3:0] expected_swap_cutoff[NUM_BEAMS];
  bit model_irq = 1'b0;
  realtime model_irq_time = 0;

  function automatic void fail(input string message);
    $error("%0t: %s", $realtime, message);
    error_count++;
  endfunction

  always @(posedge clk_i or negedge core_rst_n) begin
    if (!core_rst_n) begin
      model_reset();
      if (model_irq) begin
        model_irq = 1'b0;
        model_irq_time = $realtime;
      end
      for (int b = 0; b < NUM_BEAMS; b++) begin
        expect_coef_write[b] = 1'b0;
        expect_swap[b] = 1'b0;
        for (int k = 0; k < PEQ_TAPS; k++) begin
          bank_q[b][0][k] <= (k == 0) ? 10'd256 : 10'd0;
          bank_q[b][1][k] <= (k == 0) ? 10'd256 : 10'd0;
        end
        bank_pointer_q[b] <= 1'b0;
        pending_q[b] <= 0;
        cutoff_q[b] <= 4'd8;
        active_mode_q[b] <= MODE_4X;
      end
    end else begin
      execution_t result;
      bit executed;
      logic [EVENT_BITS-1:0] w1c[NUM_BEAMS];
      logic [COUNTER_REGS-1:0] clear[NUM_BEAMS];
      bit irq_now;

      // outputs that the previous cycle's execution must produce now
      for (int b = 0; b < NUM_BEAMS; b++) begin
        if (peq_coef_write[b].write !== expect_coef_write[b]) begin
          fail($sformatf(
               "beam %0d coefficient write %0b, expected %0b",
               b,
               peq_coef_write[b].write,
               expect_coef_write[b]
               ));
        end else if (expect_coef_write[b] &&
                     (peq_coef_write[b].index !== expected_coef_write[b].index ||
                      peq_coef_write[b].value !== expected_coef_write[b].value)) begin
          fail($sformatf(
               "beam %0d coefficient write %0d=%h, expected %0d=%h",
               b,
               peq_coef_write[b].index,
               peq_coef_write[b].value,
               expected_coef_write[b].index,
               expected_coef_write[b].value
               ));
        end
        if (peq_swap[b].request !== expect_swap[b]) begin
          fail($sformatf(
               "beam %0d swap request %0b, expected %0b", b, peq_swap[b].request, expect_swap[b]));
        end else if (expect_swap[b] && peq_swap[b].cutoff !== expected_swap_cutoff[b]) begin
          fail($sformatf(
               "beam %0d swap cutoff %0d, expected %0d",
               b,
               peq_swap[b].cutoff,
               expected_swap_cutoff[b]
               ));
        end
        expect_coef_write[b] = 1'b0;
        expect_swap[b] = 1'b0;
        w1c[b] = '0;
        clear[b] = '0;
      end

      // execution of this cycle
      executed = reg_access === 1'b1;
      if (executed) begin
        result = model_execute(reg_write, reg_addr, reg_wdata, reg_strb);
        if (issued == null) begin
          fail("execution with no request issued");
        end else begin
          issued.executions++;
          if (issued.executions > 1) fail($sformatf("access %0d executed twice", issued.id));
          if (reg_write !== issued.write || reg_addr !== issued.addr ||
              (issued.write && (reg_wdata !== issued.wdata || reg_strb !== issued.strb))) begin
            fail($sformatf(
                 "access %0d executed as %0b %h %h %h, issued as %0b %h %h %h",
                 issued.id,
                 reg_write,
                 reg_addr,
                 reg_wdata,
                 reg_strb,
                 issued.write,
                 issued.addr,
                 issued.wdata,
                 issued.strb
                 ));
          end
          issued.expected = result;
          issued.execution_time = $realtime;
        end

        // write effects
        if (reg_write && !result.error) begin
          logic [31:0] mask;
          logic [31:0] reset_value;
          logic [31:0] writable;
          mask = byte_mask(reg_strb);
          case (result.kind)
            KIND_RW: begin
              if (result.beam < 0) begin
                void'(global_rw({reg_addr[11:2], 2'b00}, reset_value, writable));
                model_global[{
                  reg_addr[11:2], 2'b00
                }] = (result.rdata & ~(mask & writable)) | (reg_wdata & mask & writable);
              end else if (reg_addr[11:2] == 10'h002) begin
                model_event_en[result.beam] = EVENT_BITS'(
                    (result.rdata & ~mask) | (reg_wdata & mask));
              end else begin
                model_fe_init[result.beam] = 16'((result.rdata & ~mask) | (reg_wdata & mask));
              end
            end
            KIND_EVENT: w1c[result.beam] = EVENT_BITS'(reg_wdata & mask);
            KIND_CLEAR: clear[result.beam] = COUNTER_REGS'(reg_wdata & mask);
            KIND_SWAP: begin
              if (reg_strb[1]) model_swap_cutoff[result.beam] = reg_wdata[11:8];
              if (reg_strb[0] && reg_wdata[0]) begin
                expect_swap[result.beam] = 1'b1;
                expected_swap_cutoff[result.beam] = model_swap_cutoff[result.beam];
              end
            end
            KIND_SHADOW: begin
              expect_coef_write[result.beam] = 1'b1;
              expected_coef_write[result.beam].write = 1'b1;
              expected_coef_write[result.beam].index = PEQ_TAP_IDX_W'(result.index);
              expected_coef_write[result.beam].value = 10'(
                  (result.rdata & ~mask) | (reg_wdata & mask));
            end
            default: ;
          endcase
        end
        if (reg_write && result.error && result.beam >= 0 && result.kind != KIND_NONE &&
            result.kind != KIND_RO) begin
          stat_pending_error++;
        end
      end

      // events and counters of this cycle, a new event wins over its clear
      for (int b = 0; b < NUM_BEAMS; b++) begin
        logic [EVENT_BITS-1:0] source;
        logic [4:0] increment[COUNTER_REGS];
        source = {
          fe_status[b].drift_disable,
          fe_status[b].defect_start,
          frame_status[b].slip,
          frame_status[b].realign,
          frame_status[b].sync_lost,
          outbuf_status[b].overflow
        };
        if ((w1c[b] & source) != 0) stat_w1c_collision++;
        model_event[b] = (model_event[b] & ~w1c[b]) | source;
        increment[0]   = 5'(frame_status[b].sync_found);
        increment[1]   = 5'(frame_status[b].sync_missed);
        increment[2]   = 5'(frame_status[b].slip);
        increment[3]   = frame_status[b].dropped_bits;
        increment[4]   = 5'(outbuf_status[b].lost_beat);
        increment[5]   = 5'(fe_status[b].defect_start);
        for (int i = 0; i < COUNTER_REGS; i++) begin
          logic [32:0] sum;
          if (clear[b][i] && increment[i] != 0) stat_clear_collision++;
          sum = 33'(clear[b][i] ? 32'd0 : model_count[b][i]) + 33'(increment[i]);
          model_count[b][i] = sum[32] ? 32'hFFFF_FFFF : sum[31:0];
        end
      end

      irq_now = 1'b0;
      for (int b = 0; b < NUM_BEAMS; b++) irq_now |= |(model_event[b] & model_event_en[b]);
      if (irq_now != model_irq) begin
        model_irq = irq_now;
        model_irq_time = $realtime;
      end

      // pre-equalizer stand-in
      for (int b = 0; b < NUM_BEAMS; b++) begin
        if (pending_q[b] > 0) begin
          pending_q[b] <= pending_q[b] - 1;
          if (pending_q[b] == 1) begin
            bank_pointer_q[b] <= !bank_pointer_q[b];
            active_mode_q[b]  <= mode;
          end
        end else begin
          if (peq_coef_write[b].write && peq_coef_write[b].index < PEQ_TAPS) begin
            bank_q[b][!bank_pointer_q[b]][peq_coef_write[b].index] <= peq_coef_write[b].value;
          end
          if (peq_swap[b].request) begin
            cutoff_q[b] <= peq_swap[b].cutoff;
            if (peq_swap[b].cutoff != cutoff_q[b] && peq_cfg.afe_latency != 0) begin
              pending_q[b] <= int'(peq_cfg.afe_latency);
            end else begin
              bank_pointer_q[b] <= !bank_pointer_q[b];
              active_mode_q[b]  <= mode;
            end
          end
        end
      end
    end
  end

  // status stimulus, driven away from the active edge
  int pulse_rate = 40;
  bit verbose = 1'b0;

  initial verbose = $test$plusargs("verbose");
  always @(rst_ni) if (verbose) $display("%0t rst_ni %0b", $realtime, rst_ni);

  int unsigned trace_from = 0;
  int unsigned trace_to = 0;

  initial begin
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
  end

  always @(posedge pclk_i) begin
    if ($realtime >= trace_from && $realtime <= trace_to) begin
      $display("%0t bus state %0d req %0b ack %0b epoch %0b in_reset %0b psel %0b penable %0b",
               $realtime, u_bridge.state_q, req, u_bridge.ack_sync, u_bridge.epoch_sync,
               u_bridge.in_reset_sync, psel_i, penable_i);
    end
  end
  always @(presetn_i) if (verbose) $display("%0t presetn_i %0b", $realtime, presetn_i);

  // in collide mode every source pulses exactly in the cycles that execute a write
  bit collide = 1'b0;
  bit quiet = 1'b0;

  always @(negedge clk_i) begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      if (collide || quiet) begin
        bit hit;
        hit = reg_access && reg_write && !quiet;
        frame_status[b].sync_found <= hit;
        frame_status[b].sync_missed <= hit;
        frame_status[b].sync_lost <= hit;
        frame_status[b].realign <= hit;
        frame_status[b].slip <= hit;
        frame_status[b].dropped_bits <= hit ? 5'd5 : 5'd0;
        outbuf_status[b].overflow <= hit;
        outbuf_status[b].lost_beat <= hit;
        fe_status[b].defect_start <= hit;
        fe_status[b].drift_disable <= hit;
        continue;
      end
      frame_status[b].sync_found <= ($urandom_range(pulse_rate) == 0);
      frame_status[b].sync_missed <= ($urandom_range(pulse_rate) == 0);
      frame_status[b].sync_lost <= ($urandom_range(4 * pulse_rate) == 0);
      frame_status[b].realign <= ($urandom_range(4 * pulse_rate) == 0);
      frame_status[b].slip <= ($urandom_range(pulse_rate) == 0);
      frame_status[b].dropped_bits <= ($urandom_range(
          pulse_rate
      ) == 0) ? 5'($urandom_range(
          7, 1
      )) : 5'd0;
      outbuf_status[b].overflow <= ($urandom_range(4 * pulse_rate) == 0);
      outbuf_status[b].lost_beat <= ($urandom_range(pulse_rate) == 0);
      fe_status[b].defect_start <= ($urandom_range(pulse_rate) == 0);
      fe_status[b].drift_disable <= ($urandom_range(4 * pulse_rate) == 0);
      if ($urandom_range(30) == 0) begin
        fe_status[b].gain_code <= 8'($urandom);
        fe_status[b].offset_code <= 8'($urandom);
        fe_status[b].gain_lock <= 1'($urandom);
        fe_status[b].offset_lock <= 1'($urandom);
        fe_status[b].dropout <= 1'($urandom);
        fe_status[b].offtrack <= 1'($urandom);
        fe_status[b].defect <= 1'($urandom);
        timing_status[b].freq <= 20'($urandom);
        timing_status[b].freq_avg <= 20'($urandom);
        timing_status[b].freq_lock <= 1'($urandom);
        timing_status[b].phase_lock <= 1'($urandom);
        timing_status[b].coasting <= 1'($urandom);
        frame_status[b].state <= sync_state_e'($urandom_range(3));
        outbuf_status[b].level <= 9'($urandom_range(258));
        for (int k = 0; k < POSTEQ_TAPS; k++) posteq_coef[b][k] <= 16'($urandom);
      end
    end
  end

  // interrupt follows the event model within the synchronizer delay
  realtime bus_release_time = 0;

  always @(posedge bus_rst_n) bus_release_time = $realtime;

  always @(posedge pclk_i) begin
    if (bus_rst_n && presetn_i && ($realtime - model_irq_time > real'(clk_ps + 3 * pclk_ps)) &&
        ($realtime - bus_release_time > real'(3 * pclk_ps))) begin
      if (irq_o !== model_irq) fail($sformatf("irq_o %0b, expected %0b", irq_o, model_irq));
    end
  end

  always @(posedge irq_o) stat_irq_rise++;
  always @(negedge irq_o) stat_irq_fall++;

  // slave outputs in a bus reset and between responses
  // A reset that starts while the synchronized reset is already low (random initial state)
  // reaches the flops only at the next bus clock edge, so the reset check waits for that edge
  // unless the bus side has left reset before.
  bit bus_left_reset = 1'b0;
  bit bus_reset_cleared = 1'b0;
  int stat_bus_reset_checks = 0;

  always @(posedge bus_rst_n) bus_left_reset = 1'b1;
  always @(posedge presetn_i) bus_reset_cleared = 1'b0;
  always @(posedge pclk_i) if (!presetn_i) bus_reset_cleared <= 1'b1;

  function automatic void check_bus_reset_outputs();
    stat_bus_reset_checks++;
    if (pready_o !== 1'b0 || pslverr_o !== 1'b0 || prdata_o !== '0 || irq_o !== 1'b0) begin
      fail($sformatf(
           "in bus reset pready_o %b pslverr_o %b prdata_o %h irq_o %b",
           pready_o,
           pslverr_o,
           prdata_o,
           irq_o
           ));
    end
  endfunction

  always @(negedge presetn_i) begin
    if (bus_left_reset) begin
      bus_reset_cleared = 1'b1;
      #1;
      if (!presetn_i) check_bus_reset_outputs();
    end
  end

  always @(negedge pclk_i) begin
    if (!presetn_i && bus_reset_cleared) begin
      check_bus_reset_outputs();
    end else if (bus_left_reset && pready_o === 1'b0 && (pslverr_o !== 1'b0 || prdata_o !== '0)) begin
      fail($sformatf("pslverr_o %b prdata_o %h without pready_o", pslverr_o, prdata_o));
    end
  end

  // apb master and access checks

  // a core reset counts for an access while the epoch flag can still be seen, which is until a
  // bounded time after both the reset and the access pending across it have ended
  realtime epoch_end = 0;

  function automatic bit reset_touches(Txn t, output bit reset_after_execution);
    realtime window;
    bit touched;
    window = real'(6 * clk_ps + 3 * pclk_ps);
    touched = 1'b0;
    reset_after_execution = 1'b0;
    for (int i = 0; i < core_reset_fall.size(); i++) begin
      realtime rise;
      rise = (i < core_reset_rise.size()) ? core_reset_rise[i] : $realtime;
      if (core_reset_fall[i] <= t.end_time && rise + window >= t.access_time) touched = 1'b1;
      if (t.executions > 0 && core_reset_fall[i] >= t.execution_time &&
          core_reset_fall[i] <= t.end_time) begin
        reset_after_execution = 1'b1;
      end
    end
    if (touched) epoch_end = t.end_time;
    else if (epoch_end + window >= t.access_time) touched = 1'b1;
    return touched;
  endfunction

  // the first access after a bus reset also waits for the idle confirmation
  function automatic bit bus_reset_near(Txn t);
    foreach (bus_reset_fall[i]) begin
      if (bus_reset_fall[i] <= t.end_time &&
          bus_reset_fall[i] + real'(20 * clk_ps + 20 * pclk_ps) >= t.access_time) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void check_txn(Txn t);
    bit touched;
    bit reset_after_execution;
    touched = reset_touches(t, reset_after_execution);
    if (t.executions > 1) return;
    if (!t.error) begin
      stat_ok++;
      if (touched) stat_ok_across_reset++;
      if (t.executions != 1) begin
        fail($sformatf("access %0d ended OKAY but executed %0d times", t.id, t.executions));
      end else if (t.expected.error) begin
        fail($sformatf("access %0d to %h ended OKAY, expected PSLVERR", t.id, t.addr));
      end else if (!t.write && t.rdata !== t.expected.rdata) begin
        fail($sformatf(
             "access %0d read %h: %h, expected %h", t.id, t.addr, t.rdata, t.expected.rdata));
      end
      if (!touched && !bus_reset_near(
              t
          ) && t.end_time - t.access_time > real'(5 * pclk_ps + 8 * clk_ps)) begin
        fail($sformatf("access %0d took %0t", t.id, t.end_time - t.access_time));
      end
      if (!touched && !bus_reset_near(t) && t.end_time - t.access_time > max_latency) begin
        max_latency = t.end_time - t.access_time;
      end
    end else begin
      if (t.rdata !== '0) fail($sformatf("access %0d PSLVERR with data %h", t.id, t.rdata));
      if (t.executions == 1 && t.expected.error) begin
        stat_error++;
      end else if (!touched) begin
        fail($sformatf(
             "access %0d to %h ended PSLVERR, executions %0d, no core reset",
             t.id,
             t.addr,
             t.executions
             ));
      end else if (t.executions == 1 && !reset_after_execution) begin
        fail($sformatf("access %0d ended PSLVERR after executing with no reset behind it", t.id));
      end else begin
        stat_reset_error++;
      end
    end
  endfunction

  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output Txn t);
    int cycles;
    int bus_resets;
    t = new();
    t.id = next_id++;
    t.write = write;
    t.addr = addr;
    t.wdata = wdata;
    t.strb = write ? strb : 4'h0;
    t.executions = 0;
    all_txns.push_back(t);
    bus_resets = bus_reset_fall.size();

    // setup phase
    @(posedge pclk_i);
    psel_i <= 1'b1;
    penable_i <= 1'b0;
    pwrite_i <= write;
    paddr_i <= addr;
    pwdata_i <= wdata;
    pstrb_i <= t.strb;
    @(posedge pclk_i);
    penable_i <= 1'b1;
    on_bus = t;

    // access phase
    cycles = 0;
    forever begin
      @(posedge pclk_i);
      if (cycles == 0) t.access_time = $realtime;
      // the master is reset together with the slave
      if (bus_reset_fall.size() != bus_resets) begin
        t.abandoned = 1'b1;
        break;
      end
      if (pready_o === 1'b1) break;

      // pending access under a held core reset
      if (!rst_ni && core_reset_fall.size() > 0) begin
        realtime start;
        start = (core_reset_fall[$] > t.access_time) ? core_reset_fall[$] : t.access_time;
        if ($realtime - start > real'(7 * pclk_ps)) begin
          fail($sformatf(
               "access %0d still pending %0t into a held core reset", t.id, $realtime - start));
          $fatal(1, "apb watchdog");
        end
      end

      cycles = rst_ni ? cycles + 1 : 1;
      if (cycles > 200 + 200 * clk_ps / pclk_ps) begin
        fail($sformatf("access %0d to %h got no pready", t.id, addr));
        $fatal(1, "apb watchdog");
      end
    end
    t.end_time = $realtime;
    t.rdata = prdata_o;
    t.error = pslverr_o;
    psel_i <= 1'b0;
    penable_i <= 1'b0;
    on_bus = null;
    if (verbose) begin
      $display("%0t access %0d %0b %h %h %h: %s%s rdata %h executions %0d at %0t", $realtime, t.id,
               t.write, t.addr, t.wdata, t.strb, t.abandoned ? "abandoned" : "",
               t.error ? "PSLVERR" : "OKAY", t.rdata, t.executions, t.execution_time);
    end
    if (t.abandoned) begin
      stat_abandoned++;
    end else begin
      // the execution, if any, is complete once the response is back
      check_txn(t);
    end
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] wdata);
    Txn t;
    apb_access(1'b1, addr, wdata, 4'hF, t);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] rdata);
    Txn t;
    apb_access(1'b0, addr, '0, 4'h0, t);
    rdata = t.rdata;
  endtask

  // addresses worth visiting
  logic [15:0] mapped[$];

  function automatic void build_address_list();
    logic [31:0] reset_value;
    logic [31:0] writable;
    mapped.delete();
    for (int offset = 0; offset < 'h1000; offset += 4) begin
      if (global_rw(12'(offset), reset_value, writable)) mapped.push_back(16'(offset));
    end
    mapped.push_back(16'h0000);
    mapped.push_back(16'h0004);
    mapped.push_back(16'h000C);
    for (int b = 0; b < NUM_BEAMS; b++) begin
      logic [15:0] base;
      base = 16'(32'h1000 * (b + 1));
      for (int offset = 0; offset <= 'h40; offset += 4) begin
        if (offset != 'h38) mapped.push_back(base + 16'(offset));
      end
      for (int k = 0; k < PEQ_TAPS; k++) begin
        mapped.push_back(base + 16'h100 + 16'(4 * k));
        mapped.push_back(base + 16'h200 + 16'(4 * k));
      end
      for (int k = 0; k < POSTEQ_TAPS; k++) mapped.push_back(base + 16'h300 + 16'(4 * k));
    end
  endfunction

  function automatic logic [15:0] random_address();
    int pick;
    pick = $urandom_range(99);
    if (pick < 75) return mapped[$urandom_range(mapped.size()-1)];
    if (pick < 80) return 16'h0100 + 16'($urandom_range(63)) & 16'hFFFC;
    if (pick < 85) return 16'h0140 + 16'($urandom_range(63)) & 16'hFFFC;
    if (pick < 90) return 16'h0800 + 16'($urandom_range(2047)) & 16'hFFFC;
    if (pick < 95)
      return 16'(32'h1000 * (NUM_BEAMS + 1 + $urandom_range(3)) + $urandom_range(4095));
    return 16'($urandom);
  endfunction

  function automatic logic [3:0] random_strobe();
    return ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF;
  endfunction

  // values that keep the swap tests interesting
  function automatic logic [31:0] random_data(input logic [15:0] addr);
    if (addr[11:0] == 12'h050 && addr[15:12] == 0)
      return 32'($urandom_range(63)) | ($urandom << 16);
    if (addr[11:0] == 12'h014 && addr[15:12] != 0)
      return ($urandom & 32'hFFFF_FFF0) | 32'($urandom_range(1));
    return $urandom;
  endfunction

  task automatic random_traffic(input int count);
    Txn t;
    for (int i = 0; i < count; i++) begin
      logic [15:0] addr;
      bit write;
      addr  = random_address();
      write = 1'($urandom_range(1));
      apb_access(write, addr, random_data(addr), random_strobe(), t);
      if (!presetn_i) wait (presetn_i);
      repeat ($urandom_range(2)) @(posedge pclk_i);
    end
  endtask

  // resets

  task automatic release_resets();
    rst_ni = 1'b0;
    presetn_i = 1'b0;
    repeat (4) @(posedge pclk_i);
    repeat (4) @(posedge clk_i);
    rst_ni = 1'b1;
    presetn_i = 1'b1;
    repeat (4) @(posedge pclk_i);
    repeat (8) @(posedge clk_i);
  endtask

  task automatic pulse_core_reset(input int unsigned length_ps);
    rst_ni = 1'b0;
    #(length_ps);
    rst_ni = 1'b1;
  endtask

  task automatic pulse_bus_reset(input int unsigned length_ps);
    presetn_i = 1'b0;
    #(length_ps);
    presetn_i = 1'b1;
  endtask

  // tests

  // holes in the calibration, monitor and preset ranges
  logic [15:0] cal_holes[] = '{
      16'h011C,
      16'h0160,
      16'h017C,
      16'h0884,
      16'h088C,
      16'h0894,
      16'h08FC,
      16'h0F84,
      16'h0FFC
  };

  // owned fields refuse writes while the sequencer is busy
  task automatic test_owned();
    Txn t;
    logic [15:0] owned[$];
    owned = '{
        16'h0008,
        16'h0020,
        16'h0040,
        16'h0064,
        16'h0108,
        16'h010C,
        16'h0110,
        16'h0114,
        16'h0118,
        16'h0140,
        16'h0800,
        16'h0890,
        16'h0F80,
        16'h1014,
        16'h1100,
        16'h2180
    };
    random_traffic(100);
    model_cal_busy = 1'b1;
    repeat (4) @(posedge clk_i);
    foreach (owned[i]) begin
      apb_access(1'b1, owned[i], 32'($urandom), 4'hF, t);
      if (!t.error) fail($sformatf("owned %h written while busy", owned[i]));
    end
    apb_access(1'b1, 16'h0100, 32'h0000_FF0E, 4'hF, t);
    if (t.error) fail("CAL_CTRL refused while busy");
    apb_access(1'b1, 16'h0024, 32'h0000_1234, 4'hF, t);
    if (t.error) fail("FE_GAIN refused while busy");
    random_traffic(400);
    model_cal_busy = 1'b0;
    repeat (4) @(posedge clk_i);
    random_traffic(200);
  endtask

  // no-signal levels, detector and framer settings refuse writes while a beam is enabled or the
  // sequencer runs
  task automatic test_held();
    Txn t;
    logic [31:0] rdata;
    logic [15:0] held[$];
    logic [31:0] value;
    held = '{16'h0034, 16'h0060, 16'h0068, 16'h00C0, 16'h00C4, 16'h00C8, 16'h00CC};
    for (int b = 0; b < NUM_BEAMS; b++) begin
      apb_access(1'b1, 16'h0008, 32'h100 << b, 4'hF, t);
      foreach (held[i]) begin
        apb_read(held[i], value);
        apb_access(1'b1, held[i], ~value, 4'(1 << (i % 4)), t);
        if (!t.error) fail($sformatf("%h written with beam %0d enabled", held[i], b));
        apb_read(held[i], rdata);
        if (rdata !== value) fail($sformatf("refused write changed %h to %h", held[i], rdata));
      end
    end
    apb_access(1'b1, 16'h0008, 32'h0, 4'hF, t);
    foreach (held[i]) begin
      apb_access(1'b1, held[i], 32'($urandom), 4'hF, t);
      if (t.error) fail($sformatf("%h refused with every beam disabled", held[i]));
    end
    model_cal_busy = 1'b1;
    repeat (4) @(posedge clk_i);
    foreach (held[i]) begin
      apb_access(1'b1, held[i], 32'($urandom), 4'hF, t);
      if (!t.error) fail($sformatf("%h written while the sequencer is busy", held[i]));
    end
    model_cal_busy = 1'b0;
    repeat (4) @(posedge clk_i);
    random_traffic(300);
  endtask

  task automatic test_reset_values();
    logic [31:0] rdata;
    Txn t;
    foreach (mapped[i]) apb_read(mapped[i], rdata);
    apb_read(16'h0004, rdata);
    if (32'(rdata[3:0]) != NUM_BEAMS || 32'(rdata[23:16]) != FRAMER_DELAY_EXPECTED) begin
      fail($sformatf("BUILD %h", rdata));
    end
    foreach (cal_holes[i]) begin
      apb_access(1'b0, cal_holes[i], '0, 4'h0, t);
      if (!t.error) fail($sformatf("unmapped %h answered OKAY", cal_holes[i]));
      apb_access(1'b1, cal_holes[i], 32'hFFFF_FFFF, 4'hF, t);
      if (!t.error) fail($sformatf("unmapped %h write answered OKAY", cal_holes[i]));
    end
    for (int offset = 'h104; offset < 'h160; offset += 4) begin
      apb_access(1'b1, 16'(offset), 32'hFFFF_FFFF, 4'hF, t);
    end
    apb_access(1'b0, 16'(32'h1000 * (NUM_BEAMS + 1)), '0, 4'h0, t);
    if (!t.error) fail("window of a missing beam answered OKAY");
    foreach (mapped[i]) apb_read(mapped[i], rdata);
  endtask

  task automatic test_errors();
    Txn t;
    logic [31:0] rdata;

    // read-only registers
    foreach (mapped[i]) begin
      apb_access(1'b1, mapped[i], 32'hFFFF_FFFF, 4'hF, t);
    end
    foreach (mapped[i]) apb_read(mapped[i], rdata);

    // writes while a swap is pending, in both beams
    apb_write(16'h0050, 32'h0000_003F);
    for (int round = 0; round < 8; round++) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        logic [15:0] base;
        base = 16'(32'h1000 * (b + 1));
        apb_access(1'b1, base + 16'h014, 32'h0000_0001 | ((round + 1) % 16) << 8, 4'hF, t);
        apb_access(1'b1, base + 16'h100 + 16'(4 * round), 32'($urandom), 4'hF, t);
        apb_access(1'b1, base + 16'h014, 32'h0000_0001, 4'hF, t);
        apb_read(base + 16'h000, rdata);
        repeat (80) @(posedge clk_i);
        apb_access(1'b1, base + 16'h100 + 16'(4 * round), 32'($urandom), 4'($urandom), t);
        apb_read(base + 16'h100 + 16'(4 * round), rdata);
      end
    end
    if (stat_pending_error == 0) fail("no write met a pending swap");
  endtask

  task automatic test_events();
    Txn t;
    logic [31:0] rdata;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      apb_write(16'(32'h1000 * (b + 1) + 'h008), 32'h3F);
    end

    // dense events for collisions, then sparse ones so the interrupt can fall
    for (int phase = 0; phase < 2; phase++) begin
      pulse_rate = (phase == 0) ? 6 : 400;
      for (int i = 0; i < 300; i++) begin
        int b;
        logic [15:0] base;
        b = $urandom_range(NUM_BEAMS - 1);
        base = 16'(32'h1000 * (b + 1));
        case ($urandom_range(
            6
        ))
          0, 1: apb_access(1'b1, base + 16'h004, $urandom, random_strobe(), t);
          2: apb_access(1'b1, base + 16'h03C, $urandom, random_strobe(), t);
          3: apb_access(1'b1, base + 16'h008, $urandom, 4'hF, t);
          4: apb_read(16'h000C, rdata);
          default: apb_read(base + 16'h004 + 16'(4 * $urandom_range(12)), rdata);
        endcase
      end
    end

    // clears that meet a new event or count in the same cycle
    collide = 1'b1;
    for (int i = 0; i < 40; i++) begin
      int b;
      logic [15:0] base;
      b = $urandom_range(NUM_BEAMS - 1);
      base = 16'(32'h1000 * (b + 1));
      apb_access(1'b1, base + 16'(($urandom_range(1) == 0) ? 'h004 : 'h03C), $urandom, 4'hF, t);
      apb_read(base + 16'h004, rdata);
      if (rdata[5:0] != 6'h3F) fail($sformatf("EVENT %h after a clear that met new events", rdata));
      apb_read(base + 16'h020 + 16'(4 * $urandom_range(5)), rdata);
    end
    collide = 1'b0;

    // interrupt raised by a new event and lowered by its clear
    for (int i = 0; i < 6; i++) begin
      int b;
      logic [15:0] base;
      b = $urandom_range(NUM_BEAMS - 1);
      base = 16'(32'h1000 * (b + 1));
      quiet = 1'b1;
      for (int c = 0; c < NUM_BEAMS; c++) begin
        apb_write(16'(32'h1000 * (c + 1) + 'h004), 32'h3F);
        apb_write(16'(32'h1000 * (c + 1) + 'h008), 32'h0);
      end
      apb_write(base + 16'h008, 32'h1 << $urandom_range(5));
      repeat (2 * pclk_ps / clk_ps + 12) @(posedge clk_i);
      repeat (4) @(posedge pclk_i);
      if (irq_o !== 1'b0) fail("irq_o high with every event clear");
      quiet   = 1'b0;
      collide = 1'b1;
      apb_write(base + 16'h03C, 32'h0);
      collide = 1'b0;
      quiet   = 1'b1;
      apb_read(16'h000C, rdata);
      if (rdata !== 32'(1 << b)) fail($sformatf("IRQ_STATUS %h, expected beam %0d", rdata, b));
      repeat (4) @(posedge pclk_i);
      if (irq_o !== 1'b1) fail("irq_o low with an enabled event");
      apb_write(base + 16'h004, 32'h3F);
      repeat (2 * pclk_ps / clk_ps + 12) @(posedge clk_i);
      repeat (4) @(posedge pclk_i);
      if (irq_o !== 1'b0) fail("irq_o high after the clear");
    end
    quiet = 1'b0;

    // counters preset near the top saturate, the preset is placed in the design and the model
    quiet = 1'b1;
    @(negedge clk_i);
    force u_regbank.g_beam[0].u_beam.count_q = {COUNTER_REGS{32'hFFFF_FFFC}};
    for (int i = 0; i < COUNTER_REGS; i++) model_count[0][i] = 32'hFFFF_FFFC;
    #1;
    release u_regbank.g_beam[0].u_beam.count_q;
    for (int i = 0; i < 3; i++) begin
      quiet   = 1'b0;
      collide = 1'b1;
      apb_write(16'h1008, 32'h0);
      collide = 1'b0;
      quiet   = 1'b1;
      for (int k = 0; k < COUNTER_REGS; k++) apb_read(16'h1020 + 16'(4 * k), rdata);
    end
    apb_read(16'h1020, rdata);
    if (rdata !== 32'hFFFF_FFFF) fail($sformatf("CNT_SYNC_FOUND %h did not saturate", rdata));
    apb_read(16'h102C, rdata);
    if (rdata !== 32'hFFFF_FFFF) fail($sformatf("CNT_DROPPED_BITS %h did not saturate", rdata));
    quiet = 1'b0;
    if (stat_irq_rise < 3 || stat_irq_fall < 3) fail("interrupt did not toggle");
    if (stat_clear_collision == 0) fail("no counter clear met an increment");
    if (stat_w1c_collision == 0) fail("no event clear met a new event");
  endtask

  task automatic test_core_reset_traffic(input int count);
    fork
      random_traffic(count);
      begin
        repeat (count / 8) begin
          #($urandom_range(40 * pclk_ps, 5 * pclk_ps));
          pulse_core_reset($urandom_range(4 * pclk_ps, 200));
        end
      end
    join
    if (stat_reset_error == 0) fail("no access ended with PSLVERR from a core reset");
  endtask

  task automatic test_bus_reset_traffic(input int count);
    fork
      random_traffic(count);
      begin
        repeat (count / 8) begin
          #($urandom_range(40 * pclk_ps, 5 * pclk_ps));
          pulse_bus_reset($urandom_range(4 * pclk_ps, 200));
        end
      end
    join
    if (stat_abandoned == 0) fail("no access was cut by a bus reset");
  endtask

  // a long core reset must end a pending access while the reset is still held
  task automatic test_long_core_reset();
    Txn t;
    logic [31:0] rdata;
    for (int round = 0; round < 40; round++) begin
      realtime fall;
      fork
        apb_access(round % 2 == 0, mapped[$urandom_range(mapped.size()-1)], $urandom, 4'hF, t);
        begin
          wait (on_bus != null);
          #($urandom_range(8 * pclk_ps + 8 * clk_ps));
          rst_ni = 1'b0;
          fall   = $realtime;
        end
      join
      if (rst_ni) wait (!rst_ni);
      if (t.end_time > fall) begin
        realtime start;
        start = (fall > t.access_time) ? fall : t.access_time;
        if (t.end_time - start > real'(7 * pclk_ps)) begin
          fail($sformatf("access %0d ended %0t after the core reset", t.id, t.end_time - start));
        end
      end

      // accesses while the reset is held
      apb_access(1'b0, 16'h0000, '0, 4'h0, t);
      if (!t.error) fail("read in core reset ended OKAY");
      apb_access(1'b1, 16'h0024, $urandom, 4'hF, t);
      if (!t.error) fail("write in core reset ended OKAY");
      repeat ($urandom_range(4, 1)) @(posedge pclk_i);
      rst_ni = 1'b1;
      repeat (6 * clk_ps / pclk_ps + 4) @(posedge pclk_i);
      apb_read(16'h0024, rdata);
      if (rdata !== 32'h0000_7262) fail($sformatf("FE_GAIN %h after a core reset", rdata));
    end
    if (stat_reset_error == 0) fail("no pending access met the core reset");
  endtask

  // a core reset shorter than one bus clock swept over the handshake of a write and a read
  task automatic test_short_core_reset();
    Txn t;
    int step;
    logic [31:0] rdata;
    step = int'(clk_ps / 4);
    for (int offset = -8; offset * step < int'(6 * pclk_ps); offset++) begin
      logic [31:0] value;
      value = $urandom;
      fork
        apb_access(offset % 2 == 0, 16'h002C, value, 4'hF, t);
        begin
          wait (on_bus != null);
          #(int'(pclk_ps) + offset * step);
          pulse_core_reset($urandom_range(pclk_ps - 1, clk_ps / 2));
        end
      join
      repeat (3) @(posedge pclk_i);
      apb_read(16'h002C, rdata);
      apb_read(16'h0024, rdata);
    end
    if (stat_reset_error == 0 || stat_ok_across_reset == 0) begin
      fail($sformatf(
           "sweep outcomes: %0d PSLVERR, %0d OKAY across a reset",
           stat_reset_error,
           stat_ok_across_reset
           ));
    end
  endtask

  // a bus reset at every point of a write in flight must never write anything else
  task automatic test_bus_reset_write();
    Txn t;
    int unsigned step;
    logic [31:0] rdata;
    step = (clk_ps < pclk_ps ? clk_ps : pclk_ps) / 5;
    for (int offset = 0; offset * step < 3 * pclk_ps + 8 * clk_ps; offset++) begin
      logic [15:0] addr;
      addr = mapped[$urandom_range(mapped.size()-1)];
      fork
        apb_access(1'b1, addr, $urandom, random_strobe(), t);
        begin
          wait (on_bus != null);
          @(posedge req);
          #(offset * step);
          pulse_bus_reset($urandom_range(3 * pclk_ps, 100));
        end
      join
      if (t.abandoned) begin
        if (t.executions > 0) stat_abandoned_executed++;
      end
      wait (presetn_i);
      for (int i = 0; i < 20; i++) apb_read(mapped[$urandom_range(mapped.size()-1)], rdata);
    end
    if (stat_abandoned_executed == 0 || stat_abandoned_executed == stat_abandoned) begin
      fail($sformatf(
           "sweep outcomes: %0d abandoned writes, %0d of them executed",
           stat_abandoned,
           stat_abandoned_executed
           ));
    end
  endtask

  // an access in the first bus cycle after each reset ends
  task automatic test_first_access();
    Txn t;

    // SYNC_PATTERN is only written while every beam is disabled
    apb_access(1'b1, 16'h0008, 32'h0, 4'hF, t);
    for (int round = 0; round < 20; round++) begin
      // bus reset
      presetn_i = 1'b0;
      repeat (2 + round % 3) @(posedge pclk_i);
      #(pclk_ps / 4);
      presetn_i = 1'b1;
      apb_access(1'b1, 16'h00C0, $urandom, 4'hF, t);
      if (t.error) fail("first write after a bus reset failed");
      apb_access(1'b0, 16'h00C0, '0, 4'h0, t);
      if (t.error) fail("first read after a bus reset failed");

      // core reset, released at a drifting phase against the bus clock
      rst_ni = 1'b0;
      repeat (3) @(posedge pclk_i);
      #((round * clk_ps) / 7);
      rst_ni = 1'b1;
      apb_access(1'b1, 16'h00C0, $urandom, 4'hF, t);
      apb_access(1'b0, 16'h00C0, '0, 4'h0, t);
      apb_access(1'b1, 16'h0008, 32'h0, 4'hF, t);
    end
  endtask

  // accesses placed at every bus cycle around the release of a core reset

  int unsigned pclk_edges = 0;
  int unsigned psel_edge = 0;
  realtime core_release_time = 0;
  realtime epoch_clear_time = 0;

  always @(posedge core_rst_n) core_release_time = $realtime;
  always @(negedge epoch) epoch_clear_time = $realtime;

  always @(posedge pclk_i) pclk_edges++;
  always @(posedge psel_i) psel_edge = pclk_edges;

  // The position is counted in bus cycles from the release to the edge that drives psel_i. At
  // 0 the setup phase is the first whole bus cycle after the release, at -1 it straddles the
  // release, and at -2 the access phase straddles it.
  task automatic test_release_access();
    localparam logic [15:0] Address = 16'h0108;
    localparam logic [31:0] ResetValue = 32'h0080_00C0;
    Txn t;
    logic [31:0] rdata;
    int unsigned lengths[$];
    int unsigned window;
    int last_position;
    int okay_first = 0;
    int error_first = 0;
    int okay_window = 0;
    int error_window = 0;
    int okay_late = 0;
    int okay_at[int];
    int error_at[int];
    int after_clear = 0;
    int up_in_reset = 0;

    window = 6 * clk_ps + 3 * pclk_ps;
    last_position = int'(window / pclk_ps) + 2;
    lengths = '{
        clk_ps / 5,
        2 * clk_ps / 3,
        3 * clk_ps / 2,
        3 * clk_ps,
        pclk_ps / 2,
        pclk_ps,
        5 * pclk_ps / 2
    };

    for (int position = -2; position <= last_position; position++) begin
      foreach (lengths[l]) begin
        for (int phase = 0; phase < 8; phase++) begin
          int unsigned offset;
          int lead;
          int unsigned release_edge;
          realtime release_time;
          bit write;
          logic [31:0] value;
          offset = (phase * pclk_ps) / 8 + 3;
          lead   = position + int'((offset + lengths[l]) / pclk_ps);
          if (lead < 0) continue;
          write = 1'($urandom_range(1));
          value = $urandom;

          @(posedge pclk_i);
          fork
            begin
              #(offset);
              pulse_core_reset(lengths[l]);
              release_time = $realtime;
              release_edge = pclk_edges;
            end
            begin
              repeat (lead) @(posedge pclk_i);
              apb_access(write, Address, value, 4'hF, t);
            end
          join

          // outcome against the position, then the register once the epoch is over
          if (int'(psel_edge) - int'(release_edge) - 1 != position) begin
            fail($sformatf(
                 "access placed at bus cycle %0d, aimed at %0d",
                 int'(psel_edge) - int'(release_edge) - 1,
                 position
                 ));
          end
          #(window + pclk_ps);
          apb_read(Address, rdata);
          if (t.error) begin
            if (t.executions != 0) fail($sformatf("refused access %0d executed", t.id));
            if (t.rdata !== '0) fail($sformatf("refused read returned %h", t.rdata));
            if (rdata !== ResetValue) begin
              fail($sformatf("refused write at bus cycle %0d left %h", position, rdata));
            end
          end else begin
            if (t.executions != 1)
              fail($sformatf("OKAY access %0d executed %0d times", t.id, t.executions));
            if (!write && t.rdata !== ResetValue) fail($sformatf("read at release %h", t.rdata));
            if (rdata !== (write ? value : ResetValue)) begin
              fail($sformatf(
                   "%s at bus cycle %0d ended OKAY, register holds %h",
                   write ? "write" : "read",
                   position,
                   rdata
                   ));
            end
          end

          // the request against the core side of the epoch
          if (t.request_time >= 0 && t.request_time < core_release_time) begin
            up_in_reset++;
            if (t.executions != 0)
              fail($sformatf("request up in reset executed, access %0d", t.id));
          end else if (t.request_time > epoch_clear_time &&
                       epoch_clear_time > core_release_time) begin
            after_clear++;
            if (t.error)
              fail($sformatf("request raised after the epoch cleared refused, access %0d", t.id));
          end

          if (t.error) error_at[position]++;
          else okay_at[position]++;
          if (position <= 0) begin
            if (t.error) error_first++;
            else okay_first++;
          end
          if (t.access_time - release_time <= real'(window)) begin
            if (t.error) error_window++;
            else okay_window++;
          end else if (!t.error) begin
            okay_late++;
          end
        end
      end
    end

    for (int position = -2; position <= last_position; position++) begin
      $display("release access at bus cycle %0d: %0d OKAY %0d PSLVERR", position, okay_at.exists(
               position) ? okay_at[position] : 0, error_at.exists(position
               ) ? error_at[position] : 0);
    end
    $display(
        "release access: first cycle %0d OKAY %0d PSLVERR, in the epoch window %0d OKAY %0d PSLVERR, after it %0d OKAY",
        okay_first, error_first, okay_window, error_window, okay_late);
    $display("release access: %0d requests up in the reset, %0d raised after the epoch cleared",
             up_in_reset, after_clear);
    if (after_clear == 0) fail("no request was raised after the epoch cleared");
    if (error_first == 0) fail("no access at the release was refused");
    if (okay_window == 0) fail("no access inside the epoch window ended OKAY");
    if (okay_late == 0) fail("no access after the epoch window");

    // With pclk ten times slower than clk a short reset and its epoch fit between two bus
    // edges, so an access in the first bus cycle can be executed.
    if (pclk_ps >= 10 * clk_ps && okay_first == 0) fail("no access at the release ended OKAY");
  endtask

  // main

  initial begin
    fe_status = '0;
    timing_status = '0;
    frame_status = '0;
    outbuf_status = '0;
    posteq_coef = '0;
  end

  initial begin
    int unsigned limit_us;
    #2;
    base_name = test_name;
    foreach (test_name[i]) begin
      if (test_name.substr(
              i, test_name.len() - 1
          ) == "_slow" || test_name.substr(
              i, test_name.len() - 1
          ) == "_fast" || test_name.substr(
              i, test_name.len() - 1
          ) == "_near") begin
        base_name = test_name.substr(0, i - 1);
      end
    end
    $display("test %s (%s) seed %0d clk %0d ps pclk %0d ps", test_name, base_name, seed, clk_ps,
             pclk_ps);
    build_address_list();
    limit_us = 20000;
    void'($value$plusargs("limit_us=%d", limit_us));
    fork
      begin
        #(real'(limit_us) * 1.0e6);
        $fatal(1, "simulation watchdog after %0d us", limit_us);
      end
    join_none

    release_resets();

    case (base_name)
      "reset_values": test_reset_values();
      "owned": test_owned();
      "held": test_held();
      "rw_random": random_traffic(1500);
      "errors": test_errors();
      "events": test_events();
      "core_reset": test_core_reset_traffic(600);
      "bus_reset": test_bus_reset_traffic(600);
      "short_core_reset": test_short_core_reset();
      "long_core_reset": test_long_core_reset();
      "bus_reset_write": test_bus_reset_write();
      "first_access": test_first_access();
      "release_access": test_release_access();
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase

    repeat (10) @(posedge pclk_i);
    $display(
        "accesses %0d: %0d OKAY (%0d across a core reset), %0d PSLVERR by decode, %0d by core reset, %0d abandoned (%0d executed)",
        all_txns.size(), stat_ok, stat_ok_across_reset, stat_error, stat_reset_error,
        stat_abandoned, stat_abandoned_executed);
    $display("longest access without reset %0t ps, limit %0d ps", max_latency,
             5 * pclk_ps + 8 * clk_ps);
    if (all_txns.size() == 0) fail("no access ran");
    if (stat_bus_reset_checks == 0) fail("outputs never checked in a bus reset");
    if (error_count != 0) $fatal(1, "TEST FAILED with %0d errors", error_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
