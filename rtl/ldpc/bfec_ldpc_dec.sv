// Inner QC-LDPC decoder: four codewords a cycle, three layered min-sum iterations unrolled.
module bfec_ldpc_dec
  import bfec_pkg::*;
  import bfec_ldpc_pkg::*;
  import bfec_ldpc_dec_pkg::*;
#(
    parameter int unsigned CODEWORDS = CW_PER_CYCLE  // below 4 only for layout at reduced size
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                              i_valid,
    input word_tag_t                         i_tag,
    input logic                              i_eos,
    input llr_t      [CODEWORDS*INNER_N-1:0] i_llr,

    output logic                      o_valid,
    output word_tag_t                 o_tag,
    output logic                      o_eos,
    output ldpc_cw_t  [CODEWORDS-1:0] o_cw
);

  // CONTROL PIPELINE
  // Stage t loads when the word in stage t-1 is valid, so a gap leaves its stages untouched.
  logic [LATENCY-1:0] valid_r;
  logic [LATENCY-1:0] eos_r;
  logic [LATENCY-1:0] load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      eos_r   <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
      eos_r   <= {eos_r[LATENCY-2:0], i_eos};
    end
  end

  assign load = {valid_r[LATENCY-2:0], i_valid};

  bfec_ldpc_delay #(
      .WIDTH($bits(word_tag_t)),
      .DEPTH(LATENCY)
  ) u_tag (
      .i_clk(i_clk),
      .i_enable(load),
      .i_data(i_tag),
      .o_data(o_tag)
  );

  assign o_valid = valid_r[LATENCY-1];
  assign o_eos   = eos_r[LATENCY-1];

  // INPUT REGISTER
  llr_t [CODEWORDS*INNER_N-1:0] llr_r;

  always_ff @(posedge i_clk) begin
    if (load[0]) llr_r <= i_llr;
  end

  // CODEWORDS
  for (genvar w = 0; w < CODEWORDS; w++) begin : g_cw
    llr_t [INNER_N-1:0] code_llr;

    // line order to code order
    for (genvar n = 0; n < INNER_N; n++) begin : g_bit
      assign code_llr[n] = llr_r[INNER_N*w+code_line(n)];
    end

    bfec_ldpc_codeword u_codeword (
        .i_clk(i_clk),
        .i_enable(load[LATENCY-1:1]),
        .i_llr(code_llr),
        .o_cw(o_cw[w])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, i_eos}))
  else $error("valid or eos unknown");
  for (genvar w = 0; w < CODEWORDS; w++) begin : g_cw_check
    a_unsat_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_valid |-> o_cw[w].unsat <= UNSAT_W'(INNER_M))
    else $error("unsatisfied count above %0d", INNER_M);
  end
`endif

endmodule
