// Column-code syndromes of the arriving block in two alternating accumulators.
module bfec_handoff_csyn
  import bfec_pkg::*;
  import bfec_gf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                                i_valid,
    input logic                                i_first,  // row pair 0 of a block
    input logic                                i_last,   // last row pair of a block
    input logic [ROWS_PER_CYCLE-1:0][COLS-1:0] i_hard,

    output logic     o_valid,
    output col_syn_t o_csyn
);

  localparam int unsigned ACCS = 2;
  localparam int unsigned GROUPS = COLS / BANKS;
  localparam int unsigned GROUP_W = $clog2(GROUPS);

  // Moving down two rows divides S1, S3 and S5 by alpha^2, alpha^6 and alpha^10.
  localparam syn_t H_ROW0 = sc_h(0);
  localparam syn_t H_ROW1 = sc_h(1);
  localparam gf11_t STEP_S1 = gf11_alpha_pow(ORDER11 - 2);
  localparam gf11_t STEP_S3 = gf11_alpha_pow(ORDER11 - 6);
  localparam gf11_t STEP_S5 = gf11_alpha_pow(ORDER11 - 10);

  function automatic syn_t step_two_rows(input syn_t h);
    return {
      gf11_mul(h[2*M11+:M11], STEP_S5), gf11_mul(h[M11+:M11], STEP_S3), gf11_mul(h[0+:M11], STEP_S1)
    };
  endfunction

  // ROW POSITION COLUMNS
  // The first row pair of a block loads the constants, so the stepped values need no reset.
  syn_t [ROWS_PER_CYCLE-1:0] h_next_r;
  syn_t [ROWS_PER_CYCLE-1:0] h_row;

  assign h_row[0] = i_first ? H_ROW0 : h_next_r[0];
  assign h_row[1] = i_first ? H_ROW1 : h_next_r[1];

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int i = 0; i < ROWS_PER_CYCLE; i++) h_next_r[i] <= step_two_rows(h_row[i]);
    end
  end

  // ACCUMULATOR CONTROL
  logic               acc_cur_r;  // accumulator of the block being written
  logic               acc_use;
  logic               xfer_r;
  logic               xfer_acc_r;
  logic [GROUP_W-1:0] xfer_group_r;

  assign acc_use = i_first ? !acc_cur_r : acc_cur_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_cur_r    <= 1'b0;
      xfer_r       <= 1'b0;
      xfer_acc_r   <= 1'b0;
      xfer_group_r <= '0;
    end else begin
      if (i_valid && i_first) acc_cur_r <= !acc_cur_r;
      if (i_valid && i_last) begin
        xfer_r       <= 1'b1;
        xfer_acc_r   <= acc_use;
        xfer_group_r <= '0;
      end else if (xfer_r) begin
        xfer_group_r <= xfer_group_r + 1'b1;
        if (xfer_group_r == GROUP_W'(GROUPS - 1)) xfer_r <= 1'b0;
      end
    end
  end

  // ACCUMULATORS
  // The first row pair overwrites, which clears the accumulator for the new block.
  syn_t delta[COLS];
  syn_t acc_r[ACCS] [COLS];

  always_comb begin
    for (int c = 0; c < COLS; c++) begin
      delta[c] = ({SYN_W{i_hard[0][c]}} & h_row[0]) ^ ({SYN_W{i_hard[1][c]}} & h_row[1]);
    end
  end

  for (genvar a = 0; a < ACCS; a++) begin : g_acc
    logic shift;
    logic update;

    assign shift  = xfer_r && xfer_acc_r == 1'(a);
    assign update = i_valid && acc_use == 1'(a);

    always_ff @(posedge i_clk) begin
      if (shift) begin
        for (int c = 0; c < COLS - BANKS; c++) acc_r[a][c] <= acc_r[a][c+BANKS];
        for (int c = COLS - BANKS; c < COLS; c++) acc_r[a][c] <= '0;
      end else if (update) begin
        for (int c = 0; c < COLS; c++) acc_r[a][c] <= (i_first ? '0 : acc_r[a][c]) ^ delta[c];
      end
    end
  end

  // TRANSFER, 32 CODES A CYCLE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_valid <= 1'b0;
    else o_valid <= xfer_r;
  end

  always_ff @(posedge i_clk) begin
    if (xfer_r) begin
      o_csyn.group <= xfer_group_r;
      for (int k = 0; k < BANKS; k++) o_csyn.syn[k] <= acc_r[xfer_acc_r][k];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_transfer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) xfer_r |-> !(i_valid && i_last))
  else $error("column transfer restarted before it ended");

  a_no_update_while_shifting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      xfer_r && i_valid |-> acc_use != xfer_acc_r)
  else $error("row pair aimed at the accumulator being transferred");
`endif

endmodule
