// Flip masks of one lane's stripe: which tiles a stripe reads and which bits it flips.
module bfec_sc_win_flip
  import bfec_pkg::*;
  import bfec_sc_win_pkg::*;
(
    input logic [TILE_W-1:0] i_s,
    input flip_code_t [STRIPE_CODES-1:0] i_codes,

    output logic [BANKS-1:0] o_row_read,  // tiles of B(i) that candidate decodes may flip
    output logic [BANKS-1:0] o_col_read,  // tiles of B(i-1)
    output logic [BANKS-1:0][TILE_BITS-1:0] o_row_mask,  // committed flips
    output logic [BANKS-1:0][TILE_BITS-1:0] o_col_mask
);

  // Code y of the stripe is row y of its row tiles and column y of its column tiles.
  always_comb begin
    o_row_read = '0;
    o_col_read = '0;
    o_row_mask = '0;
    o_col_mask = '0;
    for (int y = 0; y < STRIPE_CODES; y++) begin
      for (int i = 0; i < SC_T; i++) begin
        logic [SC_POS_W-1:0] p;
        logic [  BANK_W-1:0] bank;
        p = i_codes[y].pos[i];
        bank = p[POS_SIDE_BIT-1:Y_W] + i_s;
        if (2'(i) < i_codes[y].count) begin
          if (p[POS_SIDE_BIT]) begin
            if (i_codes[y].cand) o_row_read[bank] = 1'b1;
            if (i_codes[y].commit) o_row_mask[bank][TILE*y+int'(p[Y_W-1:0])] = 1'b1;
          end else begin
            if (i_codes[y].cand) o_col_read[bank] = 1'b1;
            if (i_codes[y].commit) o_col_mask[bank][TILE*int'(p[Y_W-1:0])+y] = 1'b1;
          end
        end
      end
    end
  end

endmodule
