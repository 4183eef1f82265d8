// Two-stage selector of a window of lanes that starts at a lane offset.
module bfec_framer_shift #(
    parameter int unsigned W = 1,  // bits per lane
    parameter int unsigned OUT_LANES = 1152,
    parameter int unsigned OFFSET_W = 11,
    parameter int unsigned IN_LANES = 2 * OUT_LANES - 1
) (
    input logic i_clk,
    input logic i_enable, // a word enters the coarse stage

    input logic [IN_LANES-1:0][W-1:0] i_data,
    input logic [OFFSET_W-1:0]        i_offset,

    output logic [OUT_LANES-1:0][W-1:0] o_data
);

  localparam int unsigned FINE_W = 5;
  localparam int unsigned STEP = 1 << FINE_W;
  localparam int unsigned MID_LANES = OUT_LANES + STEP - 1;
  localparam int unsigned PAD_LANES = ((1 << (OFFSET_W - FINE_W)) - 1) * STEP + MID_LANES;
  localparam int unsigned PAD_IDX_W = $clog2(PAD_LANES);
  localparam int unsigned MID_IDX_W = $clog2(MID_LANES);

  // COARSE STEP, REGISTERED
  // Offsets stop at IN_LANES - OUT_LANES. The input is padded with zero lanes to the reach
  // of the full offset width so that no select leaves its source.
  logic [PAD_LANES-1:0][W-1:0] padded;

  assign padded = (PAD_LANES * W)'(i_data);

  logic [MID_LANES-1:0][W-1:0] mid_r;
  logic [   FINE_W-1:0]        fine_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      mid_r  <= padded[PAD_IDX_W'({i_offset[OFFSET_W-1:FINE_W], FINE_W'(0)})+:MID_LANES];
      fine_r <= i_offset[FINE_W-1:0];
    end
  end

  // FINE STEP
  assign o_data = mid_r[MID_IDX_W'(fine_r)+:OUT_LANES];

endmodule
