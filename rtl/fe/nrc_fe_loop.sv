`include "nrc_assert.svh"

module nrc_fe_loop #(
    parameter bit SIGNED_CODE = 1'b0,
    parameter bit SUBTRACT = 1'b0,
    parameter logic [7:0] RESET_CODE = 8'd0
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               flush_i,
    input  logic               enable_i,
    input  logic        [ 7:0] init_i,
    input  logic signed [17:0] step_i,
    input  logic               in_window_i,
    input  logic               tick_i,
    input  logic               snap_tick_i,
    input  logic               defect_d_i,
    input  logic               defect_q_i,
    input  logic               armed_i,
    input  logic               disable_i,
    input  logic        [ 3:0] avg_shift_i,
    input  logic signed [19:0] level_i,
    output logic        [ 7:0] code_o,
    output logic               lock_o,
    output logic        [ 7:0] dev_o
);

  localparam int unsigned ACC_W = 16;
  localparam int unsigned SUM_W = 19;
  localparam int unsigned DRIFT_W = 20;
  localparam int unsigned DIFF_W = DRIFT_W + 1;
  localparam logic signed [SUM_W-1:0] ACC_MIN = SIGNED_CODE ? -(SUM_W'(1) <<< (ACC_W - 1)) : '0;
  localparam logic signed [SUM_W-1:0] ACC_MAX = SIGNED_CODE ?
      (SUM_W'(1) <<< (ACC_W - 1)) - SUM_W'(1) : (SUM_W'(1) <<< ACC_W) - SUM_W'(1);

  logic [ACC_W-1:0] acc_q;
  logic signed [DRIFT_W-1:0] avg_q;
  logic [7:0] snap_new_q;
  logic [7:0] snap_old_q;
  logic lock_q;
  logic [1:0] lock_count_q;
  logic signed [DIFF_W-1:0] diff_q;
  logic [7:0] dev_q;

  logic signed [SUM_W-1:0] acc_ext;
  logic signed [DRIFT_W-1:0] drift;
  logic signed [DRIFT_W-1:0] init_ext;
  logic signed [DRIFT_W-1:0] reset_ext;
  logic signed [SUM_W-1:0] step_ext;
  logic signed [SUM_W-1:0] sum;
  logic [ACC_W-1:0] acc_step;
  logic signed [DRIFT_W-1:0] avg_next;
  logic [DIFF_W-1:0] diff_mag;
  logic held;
  logic restore;
  logic run;

  assign acc_ext = SIGNED_CODE ? SUM_W'($signed(acc_q)) : $signed({3'b000, acc_q});
  assign step_ext = SUM_W'(step_i);
  assign held = defect_d_i || defect_q_i;
  assign restore = defect_d_i && !defect_q_i;
  assign run = tick_i && !held;

  // accumulator with clamp
  assign sum = SUBTRACT ? acc_ext - step_ext : acc_ext + step_ext;

  always_comb begin
    if (sum < ACC_MIN) begin
      acc_step = ACC_MIN[ACC_W-1:0];
    end else if (sum > ACC_MAX) begin
      acc_step = ACC_MAX[ACC_W-1:0];
    end else begin
      acc_step = sum[ACC_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= {RESET_CODE, 8'h00};
    end else if (flush_i || !enable_i) begin
      acc_q <= {init_i, 8'h00};
    end else if (restore) begin
      acc_q <= {snap_old_q, 8'h00};
    end else if (run) begin
      acc_q <= acc_step;
    end
  end

  // lock after four agreeing updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
      lock_count_q <= '0;
    end else if (flush_i || !enable_i || disable_i) begin
      lock_q <= 1'b0;
      lock_count_q <= '0;
    end else if (run) begin
      if (in_window_i == lock_q) begin
        lock_count_q <= '0;
      end else if (lock_count_q == 2'd3) begin
        lock_q <= !lock_q;
        lock_count_q <= '0;
      end else begin
        lock_count_q <= lock_count_q + 2'd1;
      end
    end
  end

  // snapshots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_new_q <= RESET_CODE;
      snap_old_q <= RESET_CODE;
    end else if (flush_i) begin
      snap_new_q <= init_i;
      snap_old_q <= init_i;
    end else if (disable_i) begin
      snap_new_q <= code_o;
      snap_old_q <= code_o;
    end else if (snap_tick_i && !held) begin
      snap_new_q <= code_o;
      snap_old_q <= snap_new_q;
    end
  end

  // slow average and deviation of the drift quantity
  assign drift = DRIFT_W'(acc_ext) + level_i;
  assign init_ext = SIGNED_CODE ? DRIFT_W'($signed({init_i, 8'h00})) : DRIFT_W'({init_i, 8'h00});
  assign reset_ext = SIGNED_CODE ? DRIFT_W'($signed(
      {RESET_CODE, 8'h00}
  )) : DRIFT_W'({RESET_CODE, 8'h00});
  assign avg_next = avg_q + DRIFT_W'(diff_q >>> avg_shift_i);
  assign diff_mag = diff_q[DIFF_W-1] ? DIFF_W'(-diff_q) : DIFF_W'(diff_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avg_q <= reset_ext;
    end else if (flush_i) begin
      avg_q <= init_ext;
    end else if (!armed_i) begin
      avg_q <= drift;
    end else if (run) begin
      avg_q <= avg_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_q <= '0;
      dev_q  <= '0;
    end else if (flush_i) begin
      diff_q <= '0;
      dev_q  <= '0;
    end else begin
      diff_q <= DIFF_W'(acc_ext) + DIFF_W'(level_i) - DIFF_W'(avg_q);
      dev_q  <= ((diff_mag >> 8) > DIFF_W'(255)) ? 8'hFF : 8'(diff_mag >> 8);
    end
  end

  assign code_o = acc_q[ACC_W-1:8];
  assign lock_o = lock_q;
  assign dev_o  = dev_q;

  `NRC_ASSERT(drift_avg_in_range,
              (avg_q >= -(DRIFT_W'(1) <<< 18)) && (avg_q < (DRIFT_W'(1) <<< 18)), clk_i, rst_ni)
  `NRC_ASSERT(no_restore_when_held, !(restore && defect_q_i), clk_i, rst_ni)
  `NRC_ASSERT(hold_freezes_code, !($past(defect_q_i) && $past(enable_i) && !$past(flush_i)
              ) || $stable(acc_q), clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(code_known, code_o, clk_i, rst_ni)

endmodule
