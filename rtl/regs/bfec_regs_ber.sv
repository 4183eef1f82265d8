// Pre-FEC BER window: corrected bits of all three stages summed over 2^K handoff frames.
module bfec_regs_ber #(
    parameter  int unsigned INNER_W  = 11,
    parameter  int unsigned FLIPS_W  = 5,
    parameter  int unsigned OUTER_W  = 7,
    parameter  int unsigned K_W      = 4,
    parameter  int unsigned K_RESET  = 10,
    localparam int unsigned TOTAL_W  = 32,
    localparam int unsigned SUM_W    = INNER_W + 1,
    localparam int unsigned FRAMES_W = (1 << K_W) - 1,
    localparam int unsigned SEQ_W    = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [INNER_W-1:0] i_inner_corr,
    input logic [FLIPS_W-1:0] i_flips,
    input logic [OUTER_W-1:0] i_outer_corr,
    input logic               i_frame,       // the handoff finished a frame

    input logic           i_restart,  // register write, the window starts again this cycle
    input logic [K_W-1:0] i_k,        // K in force from this cycle
    input logic           i_k_zero,   // K of a restart is zero, valid with i_restart

    output logic [TOTAL_W-1:0] o_total,
    output logic [    K_W-1:0] o_k,
    output logic               o_valid,
    output logic [  SEQ_W-1:0] o_windows,
    output logic               o_done
);

  // CORRECTION SUM
  logic [SUM_W-1:0] sum_r;
  logic             frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r   <= '0;
      frame_r <= 1'b0;
    end else begin
      sum_r   <= SUM_W'(i_inner_corr) + SUM_W'(i_flips) + SUM_W'(i_outer_corr);
      frame_r <= i_frame;
    end
  end

  // WINDOW
  // A restart selects after the adder, so the bus write stays off the 32-bit carry path.
  logic [ TOTAL_W-1:0] acc_r;
  logic [   TOTAL_W:0] acc_sum;
  logic [ TOTAL_W-1:0] acc_sat;
  logic [ TOTAL_W-1:0] acc_nxt;
  logic [FRAMES_W-1:0] frames_r;
  logic [FRAMES_W-1:0] frames_nxt;
  logic [FRAMES_W-1:0] last_nxt;
  logic [FRAMES_W-1:0] last_r;  // frames before the closing one
  logic                close;

  assign last_nxt = ~({FRAMES_W{1'b1}} << i_k);
  assign acc_sum = {1'b0, acc_r} + (TOTAL_W + 1)'(sum_r);
  assign acc_sat = acc_sum[TOTAL_W] ? '1 : acc_sum[TOTAL_W-1:0];
  assign acc_nxt = i_restart ? TOTAL_W'(sum_r) : acc_sat;
  assign frames_nxt = i_restart ? FRAMES_W'(frame_r) : frames_r + FRAMES_W'(frame_r);

  // A restart with K = 0 and a frame in the same cycle closes a one-frame window at once.
  assign close = frame_r && (i_restart ? i_k_zero : frames_r == last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r    <= '0;
      frames_r <= '0;
      last_r   <= ~({FRAMES_W{1'b1}} << K_RESET);
    end else begin
      last_r <= last_nxt;
      if (close) begin
        acc_r    <= '0;
        frames_r <= '0;
      end else begin
        acc_r    <= acc_nxt;
        frames_r <= frames_nxt;
      end
    end
  end

  // LAST COMPLETE WINDOW
  logic [TOTAL_W-1:0] total_r;
  logic [    K_W-1:0] k_r;
  logic               valid_r;
  logic [  SEQ_W-1:0] windows_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      total_r   <= '0;
      k_r       <= '0;
      valid_r   <= 1'b0;
      windows_r <= '0;
    end else if (close) begin
      total_r   <= acc_nxt;
      k_r       <= i_k;
      valid_r   <= 1'b1;
      windows_r <= windows_r + 1'b1;
    end
  end

  assign o_total = total_r;
  assign o_k = k_r;
  assign o_valid = valid_r;
  assign o_windows = windows_r;
  assign o_done = close;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_frames_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_restart |-> frames_r <= last_r)
  else $error("window ran past 2^K frames");
  a_k_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart |-> i_k_zero == (i_k == '0))
  else $error("zero K of a restart misreported");
  a_clear_after_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close |=> acc_r == '0 && frames_r == '0)
  else $error("window not restarted after closing");
`endif

endmodule
