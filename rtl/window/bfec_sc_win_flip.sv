// Flip masks of one lane's stripe: which tiles a stripe reads and which bits it flips.
module bfec_sc_win_flip
  import bfec_pkg::*;
  import bfec_sc_win_pkg::*;
(
    input flip_code_t [STRIPE_CODES-1:0] i_codes,

    output logic [SIDES-1:0][BANKS-1:0] o_read,  // tiles that candidate decodes may flip
    output logic [SIDES-1:0][BANKS-1:0] o_write,  // tiles with at least one committed flip
    output logic [SIDES-1:0][BANKS-1:0][TILE_BITS-1:0] o_mask
);

  // Code y of the stripe is row y of its row tiles and column y of its column tiles.
  always_comb begin
    o_read  = '0;
    o_write = '0;
    for (int side = 0; side < SIDES; side++) o_mask[side] = '0;
    for (int y = 0; y < STRIPE_CODES; y++) begin
      for (int i = 0; i < SC_T; i++) begin
        logic [SC_POS_W-1:0] p;
        logic [  BANK_W-1:0] bank;
        p = i_codes[y].pos[i];
        bank = p[POS_SIDE_BIT-1:Y_W];
        if (i_codes[y].cand && i_codes[y].live[i]) o_read[!p[POS_SIDE_BIT]][bank] = 1'b1;
        if (i_codes[y].commit && i_codes[y].live[i]) begin
          if (p[POS_SIDE_BIT]) begin
            o_write[0][bank] = 1'b1;
            o_mask[0][bank][TILE*y+int'(p[Y_W-1:0])] = 1'b1;
          end else begin
            o_write[1][bank] = 1'b1;
            o_mask[1][bank][TILE*int'(p[Y_W-1:0])+y] = 1'b1;
          end
        end
      end
    end
  end

endmodule
