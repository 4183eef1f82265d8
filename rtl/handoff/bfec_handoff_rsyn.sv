// Row-code syndromes of a released row pair over positions 512..1023.
module bfec_handoff_rsyn
  import bfec_pkg::*;
  import bfec_gf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                                i_valid,
    input logic [    WORD_IDX_W-1:0]           i_word,
    input logic [ROWS_PER_CYCLE-1:0][COLS-1:0] i_hard,

    output logic     [ROWS_PER_CYCLE-1:0] o_valid,
    output row_syn_t [ROWS_PER_CYCLE-1:0] o_rsyn
);

  localparam int unsigned GROUP = 64;
  localparam int unsigned GROUPS = COLS / GROUP;

  // ROW POSITION COLUMNS
  // One constant per column keeps every elaboration-time evaluation short.
  syn_t [COLS-1:0] h_col;

  for (genvar c = 0; c < COLS; c++) begin : g_col
    localparam syn_t H = sc_h(COLS + c);
    assign h_col[c] = H;
  end

  // PARTIAL SYNDROMES PER COLUMN GROUP
  logic                                  valid_s1_r;
  logic [    WORD_IDX_W-1:0]             word_s1_r;
  syn_t [ROWS_PER_CYCLE-1:0][GROUPS-1:0] part_nxt;
  syn_t [ROWS_PER_CYCLE-1:0][GROUPS-1:0] part_r;

  always_comb begin
    for (int i = 0; i < ROWS_PER_CYCLE; i++) begin
      for (int g = 0; g < GROUPS; g++) begin
        part_nxt[i][g] = '0;
        for (int c = GROUP * g; c < GROUP * (g + 1); c++) begin
          part_nxt[i][g] ^= {SYN_W{i_hard[i][c]}} & h_col[c];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_s1_r <= 1'b0;
    else valid_s1_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      word_s1_r <= i_word;
      part_r    <= part_nxt;
    end
  end

  // ROW SYNDROMES
  row_syn_t [ROWS_PER_CYCLE-1:0] rsyn_nxt;

  always_comb begin
    for (int i = 0; i < ROWS_PER_CYCLE; i++) begin
      rsyn_nxt[i].row = {word_s1_r, 1'(i)};
      rsyn_nxt[i].syn = '0;
      for (int g = 0; g < GROUPS; g++) rsyn_nxt[i].syn ^= part_r[i][g];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_valid <= '0;
    else o_valid <= {ROWS_PER_CYCLE{valid_s1_r}};
  end

  always_ff @(posedge i_clk) begin
    if (valid_s1_r) o_rsyn <= rsyn_nxt;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_hard_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_hard))
  else $error("released hard bits unknown");
`endif

endmodule
